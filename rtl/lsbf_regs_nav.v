// Navigation registers

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_nav #(
    parameter N_MAST = 64
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        win_req,
    input  wire                        win_we,
    // The register block decodes the window, and only the low word of the time is read back
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `LSBF_ADDR_W-1:0] win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `LSBF_DATA_W-1:0] win_wdata,
    input  wire [    `LSBF_DATA_W-1:0] win_wmask,
    output wire                        win_ack,
    output wire [    `LSBF_DATA_W-1:0] win_rdata,
    output wire                        win_err,
    input  wire                        cnt_clr,
    output wire [    `LSBF_DATA_W-1:0] cfg_coast_age,
    output wire [    `LSBF_DATA_W-1:0] cfg_max_age,
    output wire [    `LSBF_DATA_W-1:0] cfg_sample_rate,
    output wire [`LSBF_MAST_IDX_W-1:0] cfg_mast_start,
    output wire                        mast_load,
    output wire [`LSBF_MAST_IDX_W-1:0] mast_load_index,
    input  wire [`LSBF_MAST_IDX_W-1:0] geo_mast_cur,
    input  wire                        geo_stale,
    input  wire                        geo_alarm,
    input  wire                        geo_held,
    input  wire                        ev_nav_reject,
    input  wire [    `LSBF_DATA_W-1:0] geo_pos,
    input  wire [    `LSBF_DATA_W-1:0] geo_vel,
    // The register block decodes the window, and only the low word of the time is read back
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `LSBF_TS_W-1:0] geo_ts
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam DATA_W = `LSBF_DATA_W;
  localparam IDX_W = `LSBF_MAST_IDX_W;
  localparam CNT_W = `LSBF_CNT_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam LOAD_BIT = `LSBF_NAV_CTRL_LOAD;

  wire [7:0] offset = win_addr[7:0];

  reg [IDX_W-1:0] start_reg;
  reg [DATA_W-1:0] coast_reg;
  reg [DATA_W-1:0] max_age_reg;
  reg [DATA_W-1:0] rate_reg;
  reg [CNT_W-1:0] reject_reg;
  reg [DATA_W-1:0] latch_vel_reg;
  reg [DATA_W-1:0] latch_ts_reg;

  reg ack_reg;
  reg err_reg;
  reg [DATA_W-1:0] rdata_reg;

  reg mapped;
  reg [DATA_W-1:0] word;
  wire first = win_req && !ack_reg;
  // Only the index field of the merged word is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] ctrl_merged =
  /* verilator lint_on UNUSEDSIGNAL */
  `LSBF_MERGE(
  {{(DATA_W - IDX_W) {1'b0}}, start_reg}, win_wdata, win_wmask)
  ;
  wire start_bad = {1'b0, ctrl_merged[IDX_W-1:0]} >= N_MAST[IDX_W:0];
  wire ctrl_write = win_we && offset == `LSBF_REG_NAV_CTRL;
  wire write_now = ack_reg && win_we && !err_reg;

  // Decode the read word
  always @* begin
    mapped = 1'b1;
    word   = {DATA_W{1'b0}};
    case (offset)
      `LSBF_REG_NAV_CTRL: word[IDX_W-1:0] = start_reg;
      `LSBF_REG_COAST_AGE: word = coast_reg;
      `LSBF_REG_MAX_AGE: word = max_age_reg;
      `LSBF_REG_SAMPLE_RATE: word = rate_reg;
      `LSBF_REG_NAV_STATUS: begin
        word[`LSBF_NAV_STATUS_MAST]   = geo_mast_cur;
        word[`LSBF_NAV_STATUS_STALE]  = geo_stale;
        word[`LSBF_NAV_STATUS_ALARM]  = geo_alarm;
        word[`LSBF_NAV_STATUS_HELD]   = geo_held;
        word[`LSBF_NAV_STATUS_REJECT] = reject_reg;
      end
      `LSBF_REG_PRED_POS: word = geo_pos;
      `LSBF_REG_PRED_VEL: word = latch_vel_reg;
      `LSBF_REG_PRED_TS: word = latch_ts_reg;
      default: mapped = 1'b0;
    endcase
  end

  // Answer in the second cycle with the values of the first
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg <= 1'b0;
      err_reg <= 1'b0;
    end else begin
      ack_reg <= first;
      err_reg <= first && (!mapped || (ctrl_write && start_bad));
    end
  end

  always @(posedge clk) begin
    if (first) rdata_reg <= win_we || !mapped ? {DATA_W{1'b0}} : word;
  end

  // Latch the velocity and time of the position read
  always @(posedge clk) begin
    if (!rst_n) begin
      latch_vel_reg <= {DATA_W{1'b0}};
      latch_ts_reg  <= {DATA_W{1'b0}};
    end else if (first && !win_we && offset == `LSBF_REG_PRED_POS) begin
      latch_vel_reg <= geo_vel;
      latch_ts_reg  <= geo_ts[DATA_W-1:0];
    end
  end

  // Apply writes at the end of the acknowledge cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg   <= {IDX_W{1'b0}};
      coast_reg   <= `LSBF_COAST_AGE_RESET;
      max_age_reg <= `LSBF_MAX_AGE_RESET;
      rate_reg    <= `LSBF_SAMPLE_RATE_RESET;
    end else if (write_now) begin
      case (offset)
        `LSBF_REG_NAV_CTRL: start_reg <= ctrl_merged[IDX_W-1:0];
        `LSBF_REG_COAST_AGE: coast_reg <= `LSBF_MERGE(coast_reg, win_wdata, win_wmask);
        `LSBF_REG_MAX_AGE: max_age_reg <= `LSBF_MERGE(max_age_reg, win_wdata, win_wmask);
        `LSBF_REG_SAMPLE_RATE: rate_reg <= `LSBF_MERGE(rate_reg, win_wdata, win_wmask);
        default: ;
      endcase
    end
  end

  // Decide the mast table load in the first cycle to drive it from a register
  reg             mast_load_reg;
  reg [IDX_W-1:0] mast_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mast_load_reg <= 1'b0;
    end else begin
      mast_load_reg <= first && ctrl_write && !start_bad && win_wdata[LOAD_BIT] &&
          win_wmask[LOAD_BIT];
    end
  end

  always @(posedge clk) begin
    if (first) mast_index_reg <= ctrl_merged[IDX_W-1:0];
  end

  // Count rejected records
  always @(posedge clk) begin
    if (!rst_n || cnt_clr) begin
      reject_reg <= {CNT_W{1'b0}};
    end else if (ev_nav_reject && reject_reg != CNT_MAX) begin
      reject_reg <= reject_reg + 1'b1;
    end
  end

  assign win_ack         = ack_reg;
  assign win_err         = err_reg;
  assign win_rdata       = rdata_reg;
  assign cfg_coast_age   = coast_reg;
  assign cfg_max_age     = max_age_reg;
  assign cfg_sample_rate = rate_reg;
  assign cfg_mast_start  = start_reg;
  assign mast_load       = mast_load_reg;
  assign mast_load_index = mast_index_reg;

endmodule
