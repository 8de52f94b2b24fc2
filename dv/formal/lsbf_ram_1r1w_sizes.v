// RAM wrapper sizes for the equivalence proofs

module lsbf_ram_1r1w_sizes (
    input  wire         clk,
    input  wire         wr_en,
    input  wire [  6:0] wr_addr,
    input  wire [256:0] wr_data,
    input  wire         rd_en,
    input  wire [  6:0] rd_addr,
    output wire [256:0] rd_data_16,
    output wire [128:0] rd_data_32,
    output wire [ 64:0] rd_data_64,
    output wire [ 32:0] rd_data_128
);

  // One macro row on each macro kind, each just over the size that maps to macros; the 16-entry
  // size has an address narrower than its macro
  lsbf_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(257)
  ) u_depth_16 (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[3:0]),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[3:0]),
      .rd_data(rd_data_16)
  );

  lsbf_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(129)
  ) u_depth_32 (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[4:0]),
      .wr_data(wr_data[128:0]),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[4:0]),
      .rd_data(rd_data_32)
  );

  lsbf_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(65)
  ) u_depth_64 (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[5:0]),
      .wr_data(wr_data[64:0]),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[5:0]),
      .rd_data(rd_data_64)
  );

  lsbf_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(33)
  ) u_depth_128 (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data[32:0]),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data_128)
  );

endmodule
