// Per-element registers

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_elem #(
    parameter N_ELEM = 16
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           wr_en,
    input  wire                           we,
    input  wire [                   10:0] addr,
    input  wire [       `LSBF_DATA_W-1:0] wdata,
    input  wire [       `LSBF_DATA_W-1:0] wmask,
    output wire                           err,
    output wire [       `LSBF_DATA_W-1:0] rd_word,
    output wire [`LSBF_CPLX_W*N_ELEM-1:0] cfg_dc,
    output wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_i,
    output wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_q,
    output wire [`LSBF_SKEW_W*N_ELEM-1:0] cfg_skew,
    output wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_i,
    output wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_q,
    input  wire [ `LSBF_CNT_W*N_ELEM-1:0] fs_cnt,
    input  wire [ `LSBF_CNT_W*N_ELEM-1:0] sat_cnt,
    input  wire [ `LSBF_CNT_W*N_ELEM-1:0] miss_cnt
);

  localparam DW = `LSBF_DATA_W;
  localparam GW = `LSBF_GAIN_W;
  localparam SW = `LSBF_SKEW_W;
  localparam CW = `LSBF_CNT_W;
  localparam XW = `LSBF_CPLX_W;
  localparam [63:0] ELEM_WIDE = ~(64'hFFFF_FFFF_FFFF_FFFF << N_ELEM);
  localparam [31:0] ELEM_ONES = ELEM_WIDE[31:0];

  wire    [`LSBF_ELEM_IDX_W-1:0] index = addr[`LSBF_ADDR_ELEM_IDX];
  wire    [                 5:0] offset = addr[5:0];

  // Hold register contents
  reg     [       XW*N_ELEM-1:0] dc_reg;
  reg     [       GW*N_ELEM-1:0] gain_i_reg;
  reg     [       GW*N_ELEM-1:0] gain_q_reg;
  reg     [       SW*N_ELEM-1:0] skew_reg;
  reg     [       GW*N_ELEM-1:0] txcal_i_reg;
  reg     [       GW*N_ELEM-1:0] txcal_q_reg;

  // Select the addressed element of every field
  reg     [              XW-1:0] sel_dc;
  reg     [              GW-1:0] sel_gain_i;
  reg     [              GW-1:0] sel_gain_q;
  reg     [              SW-1:0] sel_skew;
  reg     [              GW-1:0] sel_txcal_i;
  reg     [              GW-1:0] sel_txcal_q;
  reg     [              CW-1:0] sel_fs;
  reg     [              CW-1:0] sel_sat;
  reg     [              CW-1:0] sel_miss;
  integer                        e;

  always @* begin
    sel_dc      = {XW{1'b0}};
    sel_gain_i  = {GW{1'b0}};
    sel_gain_q  = {GW{1'b0}};
    sel_skew    = {SW{1'b0}};
    sel_txcal_i = {GW{1'b0}};
    sel_txcal_q = {GW{1'b0}};
    sel_fs      = {CW{1'b0}};
    sel_sat     = {CW{1'b0}};
    sel_miss    = {CW{1'b0}};
    for (e = 0; e < N_ELEM; e = e + 1) begin
      if (index == e[`LSBF_ELEM_IDX_W-1:0]) begin
        sel_dc      = sel_dc | dc_reg[e*XW+:XW];
        sel_gain_i  = sel_gain_i | gain_i_reg[e*GW+:GW];
        sel_gain_q  = sel_gain_q | gain_q_reg[e*GW+:GW];
        sel_skew    = sel_skew | skew_reg[e*SW+:SW];
        sel_txcal_i = sel_txcal_i | txcal_i_reg[e*GW+:GW];
        sel_txcal_q = sel_txcal_q | txcal_q_reg[e*GW+:GW];
        sel_fs      = sel_fs | fs_cnt[e*CW+:CW];
        sel_sat     = sel_sat | sat_cnt[e*CW+:CW];
        sel_miss    = sel_miss | miss_cnt[e*CW+:CW];
      end
    end
  end

  // Select the addressed register
  reg          mapped;
  reg [DW-1:0] word;

  always @* begin
    mapped = 1'b1;
    word   = {DW{1'b0}};
    case (offset)
      `LSBF_EREG_DC:       word = sel_dc;
      `LSBF_EREG_GAIN_I:   word[GW-1:0] = sel_gain_i;
      `LSBF_EREG_GAIN_Q:   word[GW-1:0] = sel_gain_q;
      `LSBF_EREG_SKEW:     word[SW-1:0] = sel_skew;
      `LSBF_EREG_FS_CNT:   word[CW-1:0] = sel_fs;
      `LSBF_EREG_SAT_CNT:  word[CW-1:0] = sel_sat;
      `LSBF_EREG_MISS_CNT: word[CW-1:0] = sel_miss;
      `LSBF_EREG_TX_CAL_I: word[GW-1:0] = sel_txcal_i;
      `LSBF_EREG_TX_CAL_Q: word[GW-1:0] = sel_txcal_q;
      default:             mapped = 1'b0;
    endcase
  end

  // Refuse elements past the build and skews over the maximum
  wire in_build = ELEM_ONES[index];
  wire skew_write = we && offset == `LSBF_EREG_SKEW && wmask[0];
  wire skew_bad = skew_write && wdata[`LSBF_SKEW_FIELD] > `LSBF_SKEW_MAX;
  wire ok = mapped && in_build && !skew_bad;

  // Decode write strobes, applied one cycle later in step with the rest of the block
  wire wr_ok = wr_en && ok;
  reg wr_dc;
  reg wr_gain_i;
  reg wr_gain_q;
  reg wr_skew;
  reg wr_txcal_i;
  reg wr_txcal_q;
  reg [`LSBF_ELEM_IDX_W-1:0] wr_index;
  reg [DW-1:0] wr_data;
  reg [DW-1:0] wr_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_dc      <= 1'b0;
      wr_gain_i  <= 1'b0;
      wr_gain_q  <= 1'b0;
      wr_skew    <= 1'b0;
      wr_txcal_i <= 1'b0;
      wr_txcal_q <= 1'b0;
    end else begin
      wr_dc      <= wr_ok && offset == `LSBF_EREG_DC;
      wr_gain_i  <= wr_ok && offset == `LSBF_EREG_GAIN_I;
      wr_gain_q  <= wr_ok && offset == `LSBF_EREG_GAIN_Q;
      wr_skew    <= wr_ok && offset == `LSBF_EREG_SKEW;
      wr_txcal_i <= wr_ok && offset == `LSBF_EREG_TX_CAL_I;
      wr_txcal_q <= wr_ok && offset == `LSBF_EREG_TX_CAL_Q;
    end
  end

  always @(posedge clk) begin
    if (wr_ok) begin
      wr_index <= index;
      wr_data  <= wdata;
      wr_mask  <= wmask;
    end
  end

  // Update the addressed element
  integer u;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (u = 0; u < N_ELEM; u = u + 1) begin
        dc_reg[u*XW+:XW]      <= {XW{1'b0}};
        gain_i_reg[u*GW+:GW]  <= `LSBF_GAIN_RESET;
        gain_q_reg[u*GW+:GW]  <= {GW{1'b0}};
        skew_reg[u*SW+:SW]    <= {SW{1'b0}};
        txcal_i_reg[u*GW+:GW] <= `LSBF_GAIN_RESET;
        txcal_q_reg[u*GW+:GW] <= {GW{1'b0}};
      end
    end else begin
      for (u = 0; u < N_ELEM; u = u + 1) begin
        if (wr_index == u[`LSBF_ELEM_IDX_W-1:0]) begin
          if (wr_dc) dc_reg[u*XW+:XW] <= `LSBF_MERGE(dc_reg[u*XW+:XW], wr_data, wr_mask);
          if (wr_gain_i) begin
            gain_i_reg[u*GW+:GW] <= `LSBF_MERGE(gain_i_reg[u*GW+:GW], wr_data[GW-1:0], wr_mask[GW-1:0]);
          end
          if (wr_gain_q) begin
            gain_q_reg[u*GW+:GW] <= `LSBF_MERGE(gain_q_reg[u*GW+:GW], wr_data[GW-1:0], wr_mask[GW-1:0]);
          end
          if (wr_skew) begin
            skew_reg[u*SW+:SW] <= `LSBF_MERGE(skew_reg[u*SW+:SW], wr_data[SW-1:0], wr_mask[SW-1:0]);
          end
          if (wr_txcal_i) begin
            txcal_i_reg[u*GW+:GW] <= `LSBF_MERGE(txcal_i_reg[u*GW+:GW], wr_data[GW-1:0],
                                                 wr_mask[GW-1:0]);
          end
          if (wr_txcal_q) begin
            txcal_q_reg[u*GW+:GW] <= `LSBF_MERGE(txcal_q_reg[u*GW+:GW], wr_data[GW-1:0],
                                                 wr_mask[GW-1:0]);
          end
        end
      end
    end
  end

  assign err         = !ok;
  assign rd_word     = word;
  assign cfg_dc      = dc_reg;
  assign cfg_gain_i  = gain_i_reg;
  assign cfg_gain_q  = gain_q_reg;
  assign cfg_skew    = skew_reg;
  assign cfg_txcal_i = txcal_i_reg;
  assign cfg_txcal_q = txcal_q_reg;

endmodule
