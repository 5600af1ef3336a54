// Proof model of the one-port RAM wrapper whose read data is free.
module alb_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // A read returns any word and holds it until the next read. This stands for a stored word
  // that may have been upset since it was written, so single- and double-bit errors and counts
  // near saturation are all reached without a memory in the proof.
  (* anyseq *)logic [WIDTH-1:0] stored;
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) rdata_r <= stored;
  end

  assign o_rdata = rdata_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_addr, i_wdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
