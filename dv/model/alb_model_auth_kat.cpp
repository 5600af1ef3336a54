#include <cstdio>
#include <sstream>
#include <string>
#include <vector>

#include "alb_model_auth.h"

namespace alb {

namespace {

const char *const kVectorScript = "dv/model/alb_auth_vectors.py";
constexpr int kReportedFailures = 5;

bool from_hex(const std::string &text, std::vector<uint8_t> &bytes) {
  bytes.clear();
  if (text == "-") return true;
  if (text.size() % 2 != 0) return false;
  for (size_t i = 0; i < text.size(); i += 2) {
    unsigned value;
    if (std::sscanf(text.c_str() + i, "%2x", &value) != 1) return false;
    bytes.push_back(uint8_t(value));
  }
  return true;
}

std::string to_hex(const Digest &digest) {
  std::string text;
  char pair[3];
  for (uint8_t byte : digest) {
    std::snprintf(pair, sizeof pair, "%02x", byte);
    text += pair;
  }
  return text;
}

}  // namespace

int auth_known_answers(unsigned seed, std::string &report) {
  std::string command = std::string("python3 ") + kVectorScript + " --seed " + std::to_string(seed);
  FILE *pipe = popen(command.c_str(), "r");
  if (pipe == nullptr) {
    report = "could not start: " + command + "\n";
    return 1;
  }
  std::string output;
  char chunk[65536];
  for (size_t count; (count = std::fread(chunk, 1, sizeof chunk, pipe)) > 0;) output.append(chunk, count);
  int status = pclose(pipe);

  std::ostringstream notes;
  int failures = 0;
  int checks[3] = {0, 0, 0};
  auto fail = [&](int line, const std::string &what) {
    if (failures++ >= kReportedFailures) return;
    if (line > 0) notes << "vector line " << line << ": ";
    notes << what << "\n";
  };
  if (status != 0) fail(0, "the vector script failed: " + command);

  std::istringstream lines(output);
  std::string line;
  for (int number = 1; std::getline(lines, line); number++) {
    std::istringstream words(line);
    std::string kind;
    words >> kind;
    std::vector<std::string> field;
    for (std::string word; words >> word;) field.push_back(word);
    std::vector<uint8_t> key, message;

    // SHA-256 of a message
    if (kind == "sha" && field.size() == 2 && from_hex(field[0], message)) {
      std::string seen = to_hex(sha256(message));
      if (seen != field[1]) fail(number, "SHA-256 of " + std::to_string(message.size()) +
                                             " bytes is " + seen + ", Python gives " + field[1]);
      checks[0]++;
      continue;
    }

    // HMAC-SHA-256 with a key of any length
    if (kind == "hmac" && field.size() == 3 && from_hex(field[0], key) && from_hex(field[1], message)) {
      std::string seen = to_hex(hmac_sha256(key, message.data(), message.size()));
      if (seen != field[2]) fail(number, "HMAC-SHA-256 of " + std::to_string(message.size()) +
                                             " bytes is " + seen + ", Python gives " + field[2]);
      checks[1]++;
      continue;
    }

    // Tag of a patch table under its header
    std::vector<uint8_t> table;
    if (kind == "table" && field.size() == 5 && from_hex(field[0], key) && key.size() == kAuthKeyBytes &&
        from_hex(field[3], table) && table.size() == kAuthTableBytes) {
      AuthKey block_key;
      std::copy(key.begin(), key.end(), block_key.begin());
      uint32_t version = std::stoul(field[1], nullptr, 16);
      uint32_t crc = std::stoul(field[2], nullptr, 16);
      std::string seen = to_hex(auth_tag(block_key, version, crc, table.data()));
      if (seen != field[4]) fail(number, "table tag is " + seen + ", Python gives " + field[4]);
      checks[2]++;
      continue;
    }

    fail(number, "line not understood: " + line.substr(0, 60));
  }

  // An empty or short answer must not pass
  if (checks[0] < 2 || checks[1] < 6 || checks[2] < 1) fail(0, "too few vectors read");
  notes << "known answers: " << checks[0] << " digests, " << checks[1] << " HMAC tags, " << checks[2]
        << " table tags, " << failures << " failed\n";
  report = notes.str();
  return failures;
}

}  // namespace alb

extern "C" int alb_model_auth_kat(int seed) {
  std::string report;
  int failures = alb::auth_known_answers(static_cast<unsigned>(seed), report);
  std::fputs(report.c_str(), stdout);
  std::fflush(stdout);
  return failures;
}
