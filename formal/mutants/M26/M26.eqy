[gold]
read_slang --top alb_policy \
  --blackboxed-module alb_policy_rom \
  --blackboxed-module alb_policy_patch \
  --blackboxed-module alb_auth \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/common/alb_ram_sp.sv \
  gold/rtl/common/macros/fakeram_256x128.sv \
  gold/rtl/policy/alb_policy_rom.sv \
  gold/rtl/policy/alb_policy_crc.sv \
  gold/rtl/policy/alb_policy_patch.sv \
  gold/rtl/auth/alb_auth_sha.sv \
  gold/rtl/auth/alb_auth.sv \
  gold/rtl/policy/alb_policy.sv
prep -top alb_policy

[gate]
read_slang --top alb_policy \
  --blackboxed-module alb_policy_rom \
  --blackboxed-module alb_policy_patch \
  --blackboxed-module alb_auth \
  rtl/pkg/alb_pkg.sv \
  rtl/common/alb_ram_sp.sv \
  rtl/common/macros/fakeram_256x128.sv \
  rtl/policy/alb_policy_rom.sv \
  rtl/policy/alb_policy_crc.sv \
  rtl/policy/alb_policy_patch.sv \
  rtl/auth/alb_auth_sha.sv \
  rtl/auth/alb_auth.sv \
  rtl/policy/alb_policy.sv
prep -top alb_policy

# Every partition goes to Yosys's own SAT induction first, which costs a fraction of a solver
# process started per partition. sby proves what it leaves.
[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
