// Global registers

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_glb #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3,
    parameter N_MAST = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         wr_en,
    input  wire                         rd_en,
    input  wire [                  7:0] addr,
    input  wire [     `LSBF_DATA_W-1:0] wdata,
    input  wire [     `LSBF_DATA_W-1:0] wmask,
    output wire                         err,
    output wire [     `LSBF_DATA_W-1:0] rd_word,
    input  wire [       `LSBF_TS_W-1:0] ts_now,
    input  wire                         epoch_next,
    input  wire [       `LSBF_TS_W-1:0] frame_next,
    input  wire                         load_done,
    output wire [`LSBF_FRAME_LEN_W-1:0] cfg_frame_len,
    output wire [       `LSBF_TS_W-1:0] cfg_load_value,
    output wire                         load_arm,
    output wire                         rx_rst,
    output wire                         tx_rst,
    output wire                         ctl_rst,
    output wire                         ctl_rst_start,
    output wire                         ctrl_tx_en,
    output wire                         ctrl_auto,
    output wire                         treq_auto,
    output wire [           N_ELEM-1:0] elem_en,
    output wire                         cnt_clr,
    input  wire [           N_BEAM-1:0] master_sel,
    input  wire [         2*N_BEAM-1:0] shadow_state,
    input  wire [      `LSBF_MAP_W-1:0] beam_map,
    output wire                         sw_ctrl_we,
    output wire [                  3:0] sw_ready,
    output wire [                  3:0] sw_discard,
    output wire                         sw_req_valid,
    input  wire                         sw_req_ready,
    output wire [     `LSBF_KIND_W-1:0] sw_req_kind,
    output wire [                  1:0] sw_req_beam,
    output wire                         sw_req_imm,
    output wire [       `LSBF_TS_W-1:0] sw_req_ts,
    output wire                         sw_req_epoch,
    output wire [     `LSBF_DATA_W-1:0] sw_req_arg0,
    output wire [     `LSBF_DATA_W-1:0] sw_req_arg1,
    input  wire                         rsp_valid,
    input  wire [                  1:0] rsp_src,
    input  wire                         rsp_refused,
    input  wire [   `LSBF_REASON_W-1:0] rsp_reason,
    input  wire [       `LSBF_TS_W-1:0] rsp_now,
    input  wire [       `LSBF_TS_W-1:0] rsp_ts,
    input  wire [`LSBF_QUEUE_CNT_W-1:0] queue_count,
    input  wire [       `LSBF_TS_W-1:0] late_ts,
    input  wire [ `LSBF_LATE_CMD_W-1:0] late_info,
    input  wire                         ev_cancel,
    input  wire [`LSBF_QUEUE_CNT_W-1:0] cancel_num,
    output wire                         push_start,
    output wire                         push_done,
    output wire                         push_refused,
    input  wire [      `LSBF_IRQ_W-1:0] int_stat,
    input  wire [      `LSBF_IRQ_W-1:0] int_stat_en,
    input  wire [      `LSBF_IRQ_W-1:0] int_sig_en,
    output wire                         int_stat_we,
    output wire                         int_stat_en_we,
    output wire                         int_sig_en_we,
    output wire                         int_force_we
);

  localparam RST_NUM = 3;
  localparam RST_RX = 0;
  localparam RST_TX = 1;
  localparam RST_CTL = 2;
  localparam [RST_NUM-1:0] RST_AFTER_RSTN = 3'b011;
  localparam RST_CNT_W = 5;
  localparam [RST_CNT_W-1:0] RST_LAST = `LSBF_RST_LEN - 1;
  localparam [`LSBF_DATA_W-1:0] CMD_CTRL_MASK = `LSBF_CMD_CTRL_MASK;
  localparam [`LSBF_DATA_W-1:0] CTRL_MASK = `LSBF_CTRL_MASK;
  localparam [`LSBF_CANCEL_CNT_W:0] CANCEL_MAX = {1'b0, {`LSBF_CANCEL_CNT_W{1'b1}}};

  // Pack the capability fields
  localparam [5:0] CAP_N_ELEM = N_ELEM[5:0];
  localparam [2:0] CAP_N_BEAM = N_BEAM[2:0];
  localparam [2:0] CAP_N_TAP = N_TAP[2:0];
  localparam [8:0] CAP_N_MAST = N_MAST[8:0];

  localparam [7:0] CAP_L_RX = `LSBF_LAT_RX;
  localparam [7:0] CAP_L_TX = `LSBF_LAT_TX;
  localparam [7:0] CAP_D_MIN = `LSBF_D_MIN;
  localparam [7:0] CAP_A = `LSBF_APPLY_LEAD;
  localparam [`LSBF_DATA_W-1:0] CAP0_VALUE = {
    7'd0, CAP_N_MAST, 1'b0, CAP_N_TAP, 1'b0, CAP_N_BEAM, 2'd0, CAP_N_ELEM
  };
  localparam [`LSBF_DATA_W-1:0] CAP1_VALUE = {CAP_A, CAP_D_MIN, CAP_L_TX, CAP_L_RX};

  wire    [                   7:0] offset = addr;

  // Hold register contents
  reg     [      `LSBF_DATA_W-1:0] ctrl_reg;
  reg                              load_arm_reg;
  reg     [      `LSBF_TS_W/2-1:0] load_lo_reg;
  reg     [      `LSBF_TS_W/2-1:0] load_hi_reg;
  reg     [ `LSBF_FRAME_LEN_W-1:0] frame_len_reg;
  reg     [            N_ELEM-1:0] elem_en_reg;
  reg     [      `LSBF_TS_W/2-1:0] cmd_ts_lo_reg;
  reg     [      `LSBF_TS_W/2-1:0] cmd_ts_hi_reg;
  reg     [      `LSBF_DATA_W-1:0] cmd_arg0_reg;
  reg     [      `LSBF_DATA_W-1:0] cmd_arg1_reg;
  reg     [      `LSBF_DATA_W-1:0] cmd_ctrl_reg;
  reg     [      `LSBF_TS_W/2-1:0] now_hi_reg;
  reg                              seq_refused_reg;
  reg     [ `LSBF_QUEUE_CNT_W-1:0] seq_count_reg;
  reg     [    `LSBF_REASON_W-1:0] seq_reason_reg;
  reg     [        `LSBF_TS_W-1:0] last_now_reg;
  reg     [        `LSBF_TS_W-1:0] last_t_reg;
  reg     [`LSBF_CANCEL_CNT_W-1:0] cancel_cnt_reg;

  // Track soft resets
  reg     [           RST_NUM-1:0] rst_run_reg;
  reg     [ RST_NUM*RST_CNT_W-1:0] rst_left_reg;
  reg                              ctl_first_reg;
  integer                          r;

  // Track the push
  reg                              sw_req_valid_reg;
  reg                              push_wait_reg;

  // Build the read word
  reg                              mapped;
  reg     [      `LSBF_DATA_W-1:0] word;
  reg     [      `LSBF_DATA_W-1:0] shadow_word;
  reg     [      `LSBF_DATA_W-1:0] map_word;
  reg     [      `LSBF_DATA_W-1:0] elem_en_word;
  integer                          b;

  // Format the beam state words, leaving beams past the build at zero
  always @* begin
    shadow_word = {`LSBF_DATA_W{1'b0}};
    map_word    = {`LSBF_DATA_W{1'b0}};
    for (b = 0; b < N_BEAM; b = b + 1) begin
      shadow_word[2*b+:2] = shadow_state[2*b+:2];
      shadow_word[`LSBF_SHADOW_STATE_MASTER_LSB+b] = master_sel[b];
      map_word[2*b+:2] = beam_map[2*b+:2];
      map_word[`LSBF_MAP_RX_EN_LSB+b] = beam_map[`LSBF_MAP_RX_EN_LSB+b];
      map_word[`LSBF_MAP_TX_MAP_LSB+2*b+:2] = beam_map[`LSBF_MAP_TX_MAP_LSB+2*b+:2];
      map_word[`LSBF_MAP_TX_EN_LSB+b] = beam_map[`LSBF_MAP_TX_EN_LSB+b];
    end
  end

  always @* begin
    elem_en_word = {`LSBF_DATA_W{1'b0}};
    elem_en_word[N_ELEM-1:0] = elem_en_reg;
  end

  // Select the read word
  always @* begin
    mapped = 1'b1;
    word   = {`LSBF_DATA_W{1'b0}};
    case (offset)
      `LSBF_REG_ID:              word = `LSBF_ID_VALUE;
      `LSBF_REG_VERSION:         word = `LSBF_VERSION_VALUE;
      `LSBF_REG_CAP0:            word = CAP0_VALUE;
      `LSBF_REG_CAP1:            word = CAP1_VALUE;
      `LSBF_REG_CTRL:            word = ctrl_reg;
      `LSBF_REG_RESET:           word = {29'd0, rst_run_reg};
      `LSBF_REG_CMD:             word = {31'd0, load_arm_reg};
      `LSBF_REG_INT_STAT:        word[`LSBF_IRQ_W-1:0] = int_stat;
      `LSBF_REG_INT_STAT_EN:     word[`LSBF_IRQ_W-1:0] = int_stat_en;
      `LSBF_REG_INT_SIG_EN:      word[`LSBF_IRQ_W-1:0] = int_sig_en;
      `LSBF_REG_INT_FORCE:       word = {`LSBF_DATA_W{1'b0}};
      `LSBF_REG_TS_NOW_LO:       word = ts_now[31:0];
      `LSBF_REG_TS_NOW_HI:       word = now_hi_reg;
      `LSBF_REG_TS_LOAD_LO:      word = load_lo_reg;
      `LSBF_REG_TS_LOAD_HI:      word = load_hi_reg;
      `LSBF_REG_FRAME_LEN:       word = frame_len_reg;
      `LSBF_REG_FRAME_NEXT_LO:   word = frame_next[31:0];
      `LSBF_REG_FRAME_NEXT_HI:   word = frame_next[63:32];
      `LSBF_REG_ELEM_EN:         word = elem_en_word;
      `LSBF_REG_CMD_TS_LO:       word = cmd_ts_lo_reg;
      `LSBF_REG_CMD_TS_HI:       word = cmd_ts_hi_reg;
      `LSBF_REG_CMD_ARG0:        word = cmd_arg0_reg;
      `LSBF_REG_CMD_ARG1:        word = cmd_arg1_reg;
      `LSBF_REG_CMD_CTRL:        word = cmd_ctrl_reg;
      `LSBF_REG_CMD_PUSH:        word = {`LSBF_DATA_W{1'b0}};
      `LSBF_REG_SEQ_STATUS: begin
        word[`LSBF_SEQ_STATUS_COUNT]   = seq_count_reg;
        word[`LSBF_SEQ_STATUS_REFUSED] = seq_refused_reg;
        word[`LSBF_SEQ_STATUS_REASON]  = seq_reason_reg;
      end
      `LSBF_REG_LATE_TS_LO:      word = late_ts[31:0];
      `LSBF_REG_LATE_TS_HI:      word = late_ts[63:32];
      `LSBF_REG_LATE_CMD:        word[`LSBF_LATE_CMD_W-1:0] = late_info & `LSBF_LATE_CMD_MASK;
      `LSBF_REG_LAST_INS_NOW_LO: word = last_now_reg[31:0];
      `LSBF_REG_LAST_INS_NOW_HI: word = last_now_reg[63:32];
      `LSBF_REG_LAST_INS_T_LO:   word = last_t_reg[31:0];
      `LSBF_REG_LAST_INS_T_HI:   word = last_t_reg[63:32];
      `LSBF_REG_CANCEL_CNT:      word[`LSBF_CANCEL_CNT_W-1:0] = cancel_cnt_reg;
      `LSBF_REG_SHADOW_CTRL:     word = {`LSBF_DATA_W{1'b0}};
      `LSBF_REG_SHADOW_STATE:    word = shadow_word;
      `LSBF_REG_BEAM_MAP:        word = map_word;
      default:                   mapped = 1'b0;
    endcase
  end

  // Stage writes to the block's own registers by one cycle
  // Strobes that leave the block are registered once from this cycle's
  // decode, so the own registers wait one cycle to take effect with them.
  reg                    wr_s1_reg;
  reg [             7:0] wr_offset_reg;
  reg [`LSBF_DATA_W-1:0] wr_data_reg;
  reg [`LSBF_DATA_W-1:0] wr_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_s1_reg <= 1'b0;
    end else begin
      wr_s1_reg <= wr_en;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      wr_offset_reg <= offset;
      wr_data_reg   <= wdata;
      wr_mask_reg   <= wmask;
    end
  end

  // Decode write strobes
  wire wr_ctrl = wr_s1_reg && wr_offset_reg == `LSBF_REG_CTRL;
  wire wr_reset = wr_s1_reg && wr_offset_reg == `LSBF_REG_RESET;
  wire wr_load_lo = wr_s1_reg && wr_offset_reg == `LSBF_REG_TS_LOAD_LO;
  wire wr_load_hi = wr_s1_reg && wr_offset_reg == `LSBF_REG_TS_LOAD_HI;
  wire wr_frame_len = wr_s1_reg && wr_offset_reg == `LSBF_REG_FRAME_LEN;
  wire wr_elem_en = wr_s1_reg && wr_offset_reg == `LSBF_REG_ELEM_EN;
  wire wr_cmd_ts_lo = wr_s1_reg && wr_offset_reg == `LSBF_REG_CMD_TS_LO;
  wire wr_cmd_ts_hi = wr_s1_reg && wr_offset_reg == `LSBF_REG_CMD_TS_HI;
  wire wr_cmd_arg0 = wr_s1_reg && wr_offset_reg == `LSBF_REG_CMD_ARG0;
  wire wr_cmd_arg1 = wr_s1_reg && wr_offset_reg == `LSBF_REG_CMD_ARG1;
  wire wr_cmd_ctrl = wr_s1_reg && wr_offset_reg == `LSBF_REG_CMD_CTRL;
  wire wr_cmd = wr_en && offset == `LSBF_REG_CMD;
  wire wr_push = wr_en && offset == `LSBF_REG_CMD_PUSH;
  wire wr_shadow = wr_en && offset == `LSBF_REG_SHADOW_CTRL;

  // Mask written bits with their strobes
  wire [2:0] reset_bits = wr_data_reg[2:0] & wr_mask_reg[2:0];
  wire [1:0] cmd_bits = wdata[1:0] & wmask[1:0];
  wire push_bit = wdata[`LSBF_CMD_PUSH_PUSH] & wmask[`LSBF_CMD_PUSH_PUSH];
  wire [3:0] ready_bits = wdata[`LSBF_SHADOW_CTRL_READY] & wmask[`LSBF_SHADOW_CTRL_READY];
  wire [3:0] discard_bits = wdata[`LSBF_SHADOW_CTRL_DISCARD] & wmask[`LSBF_SHADOW_CTRL_DISCARD];

  // Update plain storage
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg      <= {`LSBF_DATA_W{1'b0}};
      load_lo_reg   <= {(`LSBF_TS_W / 2) {1'b0}};
      load_hi_reg   <= {(`LSBF_TS_W / 2) {1'b0}};
      frame_len_reg <= {`LSBF_FRAME_LEN_W{1'b0}};
      elem_en_reg   <= {N_ELEM{1'b1}};
      cmd_ts_lo_reg <= {(`LSBF_TS_W / 2) {1'b0}};
      cmd_ts_hi_reg <= {(`LSBF_TS_W / 2) {1'b0}};
      cmd_arg0_reg  <= {`LSBF_DATA_W{1'b0}};
      cmd_arg1_reg  <= {`LSBF_DATA_W{1'b0}};
      cmd_ctrl_reg  <= {`LSBF_DATA_W{1'b0}};
    end else begin
      if (wr_ctrl) ctrl_reg <= `LSBF_MERGE(ctrl_reg, wr_data_reg, wr_mask_reg & CTRL_MASK);
      if (wr_load_lo) load_lo_reg <= `LSBF_MERGE(load_lo_reg, wr_data_reg, wr_mask_reg);
      if (wr_load_hi) load_hi_reg <= `LSBF_MERGE(load_hi_reg, wr_data_reg, wr_mask_reg);
      if (wr_frame_len) frame_len_reg <= `LSBF_MERGE(frame_len_reg, wr_data_reg, wr_mask_reg);
      if (wr_elem_en) elem_en_reg <= `LSBF_MERGE(elem_en_reg, wr_data_reg[N_ELEM-1:0], wr_mask_reg[N_ELEM-1:0]);
      if (wr_cmd_ts_lo) cmd_ts_lo_reg <= `LSBF_MERGE(cmd_ts_lo_reg, wr_data_reg, wr_mask_reg);
      if (wr_cmd_ts_hi) cmd_ts_hi_reg <= `LSBF_MERGE(cmd_ts_hi_reg, wr_data_reg, wr_mask_reg);
      if (wr_cmd_arg0) cmd_arg0_reg <= `LSBF_MERGE(cmd_arg0_reg, wr_data_reg, wr_mask_reg);
      if (wr_cmd_arg1) cmd_arg1_reg <= `LSBF_MERGE(cmd_arg1_reg, wr_data_reg, wr_mask_reg);
      if (wr_cmd_ctrl) cmd_ctrl_reg <= `LSBF_MERGE(cmd_ctrl_reg, wr_data_reg, wr_mask_reg & CMD_CTRL_MASK);
    end
  end

  // Keep a copy of CTRL.AUTO for the training request select alone
  // The select fans out to every bit of the request on its way to the
  // correlator's start tag, so it gets a flop of its own.
  reg treq_auto_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      treq_auto_reg <= 1'b0;
    end else if (wr_ctrl && wr_mask_reg[`LSBF_CTRL_AUTO]) begin
      treq_auto_reg <= wr_data_reg[`LSBF_CTRL_AUTO];
    end
  end

  // Register the strobes that leave the block
  // A CMD write arms the load one cycle late, in step with its counter clear.
  reg arm_set_reg;
  reg cnt_clr_reg;
  reg sw_ctrl_we_reg;
  reg [3:0] sw_ready_reg;
  reg [3:0] sw_discard_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_set_reg    <= 1'b0;
      cnt_clr_reg    <= 1'b0;
      sw_ctrl_we_reg <= 1'b0;
      sw_ready_reg   <= 4'd0;
      sw_discard_reg <= 4'd0;
    end else begin
      arm_set_reg    <= wr_cmd && cmd_bits[`LSBF_CMD_TS_LOAD_ARM];
      cnt_clr_reg    <= wr_cmd && cmd_bits[`LSBF_CMD_CNT_CLR];
      sw_ctrl_we_reg <= wr_shadow;
      sw_ready_reg   <= wr_shadow ? ready_bits : 4'd0;
      sw_discard_reg <= wr_shadow ? discard_bits : 4'd0;
    end
  end

  // Arm the timestamp load
  // A load in the same cycle as a new arm consumes the arm it found, so the
  // clear wins only when the arm was already set.
  always @(posedge clk) begin
    if (!rst_n) begin
      load_arm_reg <= 1'b0;
    end else if (load_done && load_arm_reg) begin
      load_arm_reg <= 1'b0;
    end else if (arm_set_reg) begin
      load_arm_reg <= 1'b1;
    end
  end

  // Start soft resets that are not already running
  // The write stage runs one cycle ahead of BVALID, so a reset in its last
  // cycle counts as ended, and a write acknowledged in the next cycle starts
  // a new reset without a gap in the run bit.
  wire [RST_NUM-1:0] rst_req = {
    reset_bits[`LSBF_RESET_CTL], reset_bits[`LSBF_RESET_TX], reset_bits[`LSBF_RESET_RX]
  };
  reg [RST_NUM-1:0] rst_busy;
  integer k;

  always @* begin
    for (k = 0; k < RST_NUM; k = k + 1) begin
      rst_busy[k] = rst_run_reg[k] && rst_left_reg[k*RST_CNT_W+:RST_CNT_W] != {RST_CNT_W{1'b0}};
    end
  end

  wire [RST_NUM-1:0] rst_start = wr_reset ? (rst_req & ~rst_busy) : {RST_NUM{1'b0}};

  // Count each reset down, the receive and transmit ones also after rst_n
  always @(posedge clk) begin
    if (!rst_n) begin
      rst_run_reg   <= RST_AFTER_RSTN;
      ctl_first_reg <= 1'b0;
      for (r = 0; r < RST_NUM; r = r + 1) rst_left_reg[r*RST_CNT_W+:RST_CNT_W] <= RST_LAST;
    end else begin
      ctl_first_reg <= rst_start[RST_CTL];
      for (r = 0; r < RST_NUM; r = r + 1) begin
        if (rst_start[r]) begin
          rst_run_reg[r] <= 1'b1;
          rst_left_reg[r*RST_CNT_W+:RST_CNT_W] <= RST_LAST;
        end else if (rst_run_reg[r]) begin
          if (rst_left_reg[r*RST_CNT_W+:RST_CNT_W] == {RST_CNT_W{1'b0}}) begin
            rst_run_reg[r] <= 1'b0;
          end else begin
            rst_left_reg[r*RST_CNT_W+:RST_CNT_W] <= rst_left_reg[r*RST_CNT_W+:RST_CNT_W] - 1'b1;
          end
        end
      end
    end
  end

  // Latch the high timestamp word on a low word read
  always @(posedge clk) begin
    if (!rst_n) begin
      now_hi_reg <= {(`LSBF_TS_W / 2) {1'b0}};
    end else if (rd_en && offset == `LSBF_REG_TS_NOW_LO) begin
      now_hi_reg <= ts_now[63:32];
    end
  end

  // Present the software command until taken, then wait for its outcome
  wire sw_rsp = rsp_valid && rsp_src == `LSBF_SRC_SW;

  assign push_start = wr_push && push_bit;

  // Stamp the push with the epoch of the cycle it is presented in
  reg sw_req_epoch_reg;

  always @(posedge clk) begin
    if (push_start) sw_req_epoch_reg <= epoch_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_req_valid_reg <= 1'b0;
      push_wait_reg    <= 1'b0;
    end else begin
      if (push_start) sw_req_valid_reg <= 1'b1;
      else if (sw_req_ready) sw_req_valid_reg <= 1'b0;

      if (sw_req_valid_reg && sw_req_ready) push_wait_reg <= 1'b1;
      else if (sw_rsp) push_wait_reg <= 1'b0;
    end
  end

  // Record every software outcome
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_refused_reg <= 1'b0;
      seq_reason_reg  <= `LSBF_REASON_NONE;
      last_now_reg    <= {`LSBF_TS_W{1'b0}};
      last_t_reg      <= {`LSBF_TS_W{1'b0}};
    end else if (sw_rsp) begin
      seq_refused_reg <= rsp_refused;
      seq_reason_reg  <= rsp_reason;
      last_now_reg    <= rsp_now;
      last_t_reg      <= rsp_ts;
    end
  end

  // Show the queue count with the outcomes, one cycle after the sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_count_reg <= {`LSBF_QUEUE_CNT_W{1'b0}};
    end else begin
      seq_count_reg <= queue_count;
    end
  end

  // Count cancelled commands, saturating
  wire [`LSBF_CANCEL_CNT_W:0] cancel_sum = {1'b0, cancel_cnt_reg} +
      {{(`LSBF_CANCEL_CNT_W + 1 - `LSBF_QUEUE_CNT_W) {1'b0}}, cancel_num};

  always @(posedge clk) begin
    if (!rst_n) begin
      cancel_cnt_reg <= {`LSBF_CANCEL_CNT_W{1'b0}};
    end else if (ev_cancel) begin
      cancel_cnt_reg <= cancel_sum > CANCEL_MAX ? CANCEL_MAX[`LSBF_CANCEL_CNT_W-1:0] :
          cancel_sum[`LSBF_CANCEL_CNT_W-1:0];
    end
  end

  assign sw_ctrl_we     = sw_ctrl_we_reg;
  assign sw_ready       = sw_ready_reg;
  assign sw_discard     = sw_discard_reg;

  assign err            = !mapped;
  assign rd_word        = word;

  assign cfg_frame_len  = frame_len_reg;
  assign cfg_load_value = {load_hi_reg, load_lo_reg};
  assign load_arm       = load_arm_reg;
  assign rx_rst         = rst_run_reg[RST_RX];
  assign tx_rst         = rst_run_reg[RST_TX];
  assign ctl_rst        = rst_run_reg[RST_CTL];
  assign ctl_rst_start  = ctl_first_reg;
  assign ctrl_tx_en     = ctrl_reg[`LSBF_CTRL_TX_EN];
  assign ctrl_auto      = ctrl_reg[`LSBF_CTRL_AUTO];
  assign treq_auto      = treq_auto_reg;
  assign elem_en        = elem_en_reg;
  assign cnt_clr        = cnt_clr_reg;

  assign sw_req_valid   = sw_req_valid_reg;
  assign sw_req_kind    = cmd_ctrl_reg[`LSBF_CMD_CTRL_KIND];
  assign sw_req_beam    = cmd_ctrl_reg[`LSBF_CMD_CTRL_BEAM];
  assign sw_req_imm     = cmd_ctrl_reg[`LSBF_CMD_CTRL_IMM];
  assign sw_req_ts      = {cmd_ts_hi_reg, cmd_ts_lo_reg};
  assign sw_req_epoch   = sw_req_epoch_reg;
  assign sw_req_arg0    = cmd_arg0_reg;
  assign sw_req_arg1    = cmd_arg1_reg;

  assign push_done      = push_wait_reg && sw_rsp;
  assign push_refused   = rsp_refused;

  assign int_stat_we    = wr_s1_reg && wr_offset_reg == `LSBF_REG_INT_STAT;
  assign int_stat_en_we = wr_s1_reg && wr_offset_reg == `LSBF_REG_INT_STAT_EN;
  assign int_sig_en_we  = wr_s1_reg && wr_offset_reg == `LSBF_REG_INT_SIG_EN;
  assign int_force_we   = wr_s1_reg && wr_offset_reg == `LSBF_REG_INT_FORCE;

endmodule
