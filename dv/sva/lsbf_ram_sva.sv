// RAM wrapper checks

module lsbf_ram_sp_sva #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // The wrapper has no reset, so the enable is checked from its first known value on
  logic known_seen = 1'b0;

  always_ff @(posedge clk) if (!$isunknown(en)) known_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  // Keep the controls known and the address in range
  a_en_known :
  assert property (known_seen |-> !$isunknown(en))
  else $error("RAM enable unknown");

  a_ctrl_known :
  assert property (en |-> !$isunknown({we, addr}))
  else $error("RAM write enable or address unknown during an access");

  a_addr_range :
  assert property (en |-> addr < DEPTH)
  else $error("RAM address %0d beyond depth %0d", addr, DEPTH);

  c_write :
  cover property (en && we);

  c_read_after_write :
  cover property (en && we ##1 en && !we && addr == $past(addr));

endmodule

// The 1R1W checks share this file with the single-port checks
/* verilator lint_off DECLFILENAME */
module lsbf_ram_1r1w_sva #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // The wrapper has no reset, so the enables are checked from their first known value on
  logic known_seen = 1'b0;

  always_ff @(posedge clk) if (!$isunknown({wr_en, rd_en})) known_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  // Keep the controls known and the addresses in range
  a_en_known :
  assert property (known_seen |-> !$isunknown({wr_en, rd_en}))
  else $error("RAM enable unknown");

  a_wr_addr :
  assert property (wr_en |-> !$isunknown(wr_addr) && wr_addr < DEPTH)
  else $error("RAM write address unknown or beyond depth %0d", DEPTH);

  a_rd_addr :
  assert property (rd_en |-> !$isunknown(rd_addr) && rd_addr < DEPTH)
  else $error("RAM read address unknown or beyond depth %0d", DEPTH);

  c_same_address :
  cover property (wr_en && rd_en && wr_addr == rd_addr);

endmodule
/* verilator lint_on DECLFILENAME */

bind lsbf_ram_sp lsbf_ram_sp_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_sp_sva (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind lsbf_ram_1r1w lsbf_ram_1r1w_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
