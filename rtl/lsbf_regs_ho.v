// Handover and tracker registers

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_ho #(
    parameter N_BEAM = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               win_req,
    input  wire                               win_we,
    // The register block decodes the window, so only the word index is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `LSBF_ADDR_W-1:0] win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `LSBF_DATA_W-1:0] win_wdata,
    input  wire [           `LSBF_DATA_W-1:0] win_wmask,
    output wire                               win_ack,
    output wire [           `LSBF_DATA_W-1:0] win_rdata,
    output wire                               win_err,
    output wire [         `LSBF_HO_CNT_W-1:0] cfg_train_interval,
    output wire [         `LSBF_HO_CNT_W-1:0] cfg_defer_limit,
    output wire [        `LSBF_HO_STEP_W-1:0] cfg_resteer_step,
    output wire [                 N_BEAM-1:0] cfg_trk_en,
    output wire [  `LSBF_TRK_ACQ_SHIFT_W-1:0] cfg_acq_shift,
    output wire [      `LSBF_HO_MARGIN_W-1:0] cfg_margin,
    output wire [       `LSBF_TRK_GAIN_W-1:0] cfg_kp,
    output wire [       `LSBF_TRK_GAIN_W-1:0] cfg_ki,
    output wire [       `LSBF_TRK_GAIN_W-1:0] cfg_kr,
    output wire [       `LSBF_TRK_GAIN_W-1:0] cfg_load_offset,
    output wire [       `LSBF_TRK_GAIN_W-1:0] cfg_acq_thresh,
    output wire [       `LSBF_TRK_GAIN_W-1:0] cfg_exit_thresh,
    output wire                               ho_init,
    output wire                               trk_restart,
    input  wire                               init_allowed,
    input  wire                               init_busy,
    input  wire [           `LSBF_DATA_W-1:0] ho_status,
    input  wire [                       15:0] ho_beam_status,
    input  wire [`LSBF_TRK_MODE_W*N_BEAM-1:0] trk_mode
);

  localparam DW = `LSBF_DATA_W;

  localparam [2:0] WORD_CTRL = 3'd0;
  localparam [2:0] WORD_CFG = 3'd1;
  localparam [2:0] WORD_MARGIN = 3'd2;
  localparam [2:0] WORD_GAIN = 3'd3;
  localparam [2:0] WORD_TRK_CFG = 3'd4;
  localparam [2:0] WORD_ACQ = 3'd5;
  localparam [2:0] WORD_HO_STATUS = 3'd6;
  localparam [2:0] WORD_TRK_STATUS = 3'd7;

  localparam [DW-1:0] TRK_EN_BITS = ((32'd1 << N_BEAM) - 32'd1) << `LSBF_HO_CFG_TRK_EN_LSB;
  localparam [DW-1:0] CFG_MASK = `LSBF_HO_CFG_MASK & (~`LSBF_HO_CFG_TRK_EN_ALL | TRK_EN_BITS);
  localparam [DW-1:0] CFG_RESET = `LSBF_HO_CFG_RESET & CFG_MASK;

  reg     [DW-1:0] cfg_reg;
  reg     [DW-1:0] margin_reg;
  reg     [DW-1:0] gain_reg;
  reg     [DW-1:0] trk_cfg_reg;
  reg     [DW-1:0] acq_reg;
  reg              ack_reg;
  reg     [DW-1:0] rdata_reg;
  reg              err_reg;
  reg              init_reg;
  reg              restart_reg;
  reg     [DW-1:0] word;
  reg     [DW-1:0] trk_status;
  integer          b;

  // Gather the tracker modes beside the roles
  always @* begin
    trk_status       = {DW{1'b0}};
    trk_status[23:8] = ho_beam_status;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      trk_status[2*b+:2] = trk_mode[2*b+:2];
    end
  end

  wire [2:0] index = win_addr[4:2];
  wire       first = win_req && !ack_reg;
  wire       write = win_req && ack_reg && win_we;
  wire       init_write = win_wmask[`LSBF_HO_CTRL_INIT] && win_wdata[`LSBF_HO_CTRL_INIT];
  wire       init_refused = win_we && index == WORD_CTRL && init_write && !init_allowed;

  // Select the read word
  always @* begin
    word = {DW{1'b0}};
    case (index)
      WORD_CTRL:       word[`LSBF_HO_CTRL_INIT] = init_busy || init_reg;
      WORD_CFG:        word = cfg_reg;
      WORD_MARGIN:     word = margin_reg;
      WORD_GAIN:       word = gain_reg;
      WORD_TRK_CFG:    word = trk_cfg_reg;
      WORD_ACQ:        word = acq_reg;
      WORD_HO_STATUS:  word = ho_status;
      WORD_TRK_STATUS: word = trk_status;
      default:         word = {DW{1'b0}};
    endcase
  end

  // Acknowledge in the second cycle, read data from the first
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      rdata_reg <= {DW{1'b0}};
      err_reg   <= 1'b0;
    end else begin
      ack_reg <= first;
      if (first) begin
        rdata_reg <= win_we ? {DW{1'b0}} : word;
        err_reg   <= init_refused;
      end
    end
  end

  // Update the settings at the end of the ack cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_reg     <= CFG_RESET;
      margin_reg  <= `LSBF_HO_MARGIN_RESET;
      gain_reg    <= `LSBF_TRK_GAIN_RESET;
      trk_cfg_reg <= `LSBF_TRK_CFG_RESET;
      acq_reg     <= `LSBF_TRK_ACQ_RESET;
    end else if (write) begin
      case (index)
        WORD_CFG: cfg_reg <= `LSBF_MERGE(cfg_reg, win_wdata, win_wmask & CFG_MASK);
        WORD_MARGIN:
        margin_reg <= `LSBF_MERGE(margin_reg, win_wdata, win_wmask & `LSBF_HO_MARGIN_MASK);
        WORD_GAIN: gain_reg <= `LSBF_MERGE(gain_reg, win_wdata, win_wmask);
        WORD_TRK_CFG: trk_cfg_reg <= `LSBF_MERGE(trk_cfg_reg, win_wdata, win_wmask);
        WORD_ACQ: acq_reg <= `LSBF_MERGE(acq_reg, win_wdata, win_wmask);
        default: ;
      endcase
    end
  end

  // Pulse the actions
  wire ctrl_write = write && index == WORD_CTRL;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_reg    <= 1'b0;
      restart_reg <= 1'b0;
    end else begin
      init_reg <= ctrl_write && init_write && !err_reg;
      restart_reg <= ctrl_write && !err_reg && win_wmask[`LSBF_HO_CTRL_TRK_RESTART] &&
          win_wdata[`LSBF_HO_CTRL_TRK_RESTART];
    end
  end

  assign win_ack            = ack_reg;
  assign win_rdata          = rdata_reg;
  assign win_err            = err_reg;

  assign cfg_train_interval = cfg_reg[`LSBF_HO_CFG_INTERVAL];
  assign cfg_defer_limit    = cfg_reg[`LSBF_HO_CFG_DEFER_LIMIT];
  assign cfg_resteer_step   = cfg_reg[`LSBF_HO_CFG_STEP];
  assign cfg_trk_en         = cfg_reg[`LSBF_HO_CFG_TRK_EN_LSB+:N_BEAM];
  assign cfg_acq_shift      = cfg_reg[`LSBF_HO_CFG_ACQ_SHIFT];
  assign cfg_margin         = margin_reg[`LSBF_HO_MARGIN_W-1:0];
  assign cfg_kp             = gain_reg[15:0];
  assign cfg_ki             = gain_reg[31:16];
  assign cfg_kr             = trk_cfg_reg[15:0];
  assign cfg_load_offset    = trk_cfg_reg[31:16];
  assign cfg_acq_thresh     = acq_reg[15:0];
  assign cfg_exit_thresh    = acq_reg[31:16];
  assign ho_init            = init_reg;
  assign trk_restart        = restart_reg;

endmodule
