// Register block

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3,
    parameter N_MAST = 64
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 reg_req,
    input  wire                                 reg_we,
    // The data bus is one word wide, so the byte lane bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `LSBF_ADDR_W-1:0] reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             `LSBF_DATA_W-1:0] reg_wdata,
    input  wire [                          3:0] reg_wstrb,
    output wire                                 reg_ack,
    output wire [             `LSBF_DATA_W-1:0] reg_rdata,
    output wire                                 reg_err,
    input  wire [               `LSBF_TS_W-1:0] now_reg,
    input  wire                                 epoch_reg,
    input  wire [               `LSBF_TS_W-1:0] frame_next,
    input  wire                                 load_done,
    output wire [        `LSBF_FRAME_LEN_W-1:0] cfg_frame_len,
    output wire [               `LSBF_TS_W-1:0] cfg_load_value,
    output wire                                 load_arm,
    output wire                                 rx_rst,
    output wire                                 tx_rst,
    output wire                                 ctl_rst,
    output wire                                 ctl_rst_start,
    output wire                                 ctrl_tx_en,
    output wire                                 ctrl_auto,
    output wire                                 treq_auto,
    output wire [                   N_ELEM-1:0] elem_en,
    output wire [      `LSBF_CPLX_W*N_ELEM-1:0] cfg_dc,
    output wire [      `LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_i,
    output wire [      `LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_q,
    output wire [      `LSBF_SKEW_W*N_ELEM-1:0] cfg_skew,
    output wire [      `LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_i,
    output wire [      `LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_q,
    output wire                                 cnt_clr,
    input  wire [       `LSBF_CNT_W*N_ELEM-1:0] fs_cnt,
    input  wire [       `LSBF_CNT_W*N_ELEM-1:0] sat_cnt,
    input  wire [       `LSBF_CNT_W*N_ELEM-1:0] miss_cnt,
    output wire [  `LSBF_MAST_IDX_W*N_BEAM-1:0] mast_idx,
    output wire [                   N_BEAM-1:0] tx_conj,
    output wire [                   N_BEAM-1:0] beam_auto,
    output wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] train_slot,
    input  wire [       `LSBF_CNT_W*N_BEAM-1:0] out_sat_cnt,
    input  wire [      `LSBF_FREQ_W*N_BEAM-1:0] nco_freq,
    input  wire [      `LSBF_RATE_W*N_BEAM-1:0] nco_rate,
    input  wire [     `LSBF_PHASE_W*N_BEAM-1:0] nco_phase,
    output wire                                 coef_wr_en,
    output wire                                 coef_wr_bank,
    output wire [         `LSBF_BEAM_IDX_W-1:0] coef_wr_beam,
    output wire [         `LSBF_ELEM_IDX_W-1:0] coef_wr_elem,
    output wire [          `LSBF_TAP_IDX_W-1:0] coef_wr_tap,
    output wire                                 coef_wr_q,
    output wire [             `LSBF_COEF_W-1:0] coef_wr_data,
    output wire [        `LSBF_COEF_STRB_W-1:0] coef_wr_strb,
    output wire                                 shift_wr_en,
    output wire                                 shift_wr_bank,
    output wire [         `LSBF_BEAM_IDX_W-1:0] shift_wr_beam,
    output wire [            `LSBF_SHIFT_W-1:0] shift_wr_data,
    output wire [                          1:0] shift_wr_tx_strb,
    output wire [              `LSBF_TXG_W-1:0] shift_wr_txg_data,
    input  wire [     2*`LSBF_TXG_W*N_BEAM-1:0] txg_regs,
    input  wire [                   N_BEAM-1:0] gen_hold,
    output wire                                 coef_rd_en,
    output wire                                 coef_rd_bank,
    output wire [         `LSBF_BEAM_IDX_W-1:0] coef_rd_beam,
    output wire [         `LSBF_ELEM_IDX_W-1:0] coef_rd_elem,
    output wire [          `LSBF_TAP_IDX_W-1:0] coef_rd_tap,
    output wire                                 coef_rd_q,
    input  wire                                 coef_rd_valid,
    input  wire [             `LSBF_COEF_W-1:0] coef_rd_data,
    input  wire [   2*`LSBF_SHIFT_W*N_BEAM-1:0] shift_regs,
    input  wire [                   N_BEAM-1:0] master_sel,
    input  wire [    `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [              `LSBF_MAP_W-1:0] beam_map,
    output wire                                 sw_ctrl_we,
    output wire [                          3:0] sw_ready,
    output wire [                          3:0] sw_discard,
    input  wire                                 sw_ctrl_err,
    output wire                                 sw_req_valid,
    input  wire                                 sw_req_ready,
    output wire [             `LSBF_KIND_W-1:0] sw_req_kind,
    output wire [                          1:0] sw_req_beam,
    output wire                                 sw_req_imm,
    output wire [               `LSBF_TS_W-1:0] sw_req_ts,
    output wire                                 sw_req_epoch,
    output wire [             `LSBF_DATA_W-1:0] sw_req_arg0,
    output wire [             `LSBF_DATA_W-1:0] sw_req_arg1,
    input  wire                                 rsp_valid,
    input  wire [                          1:0] rsp_src,
    input  wire                                 rsp_refused,
    input  wire [           `LSBF_REASON_W-1:0] rsp_reason,
    input  wire [               `LSBF_TS_W-1:0] rsp_now,
    input  wire [               `LSBF_TS_W-1:0] rsp_ts,
    input  wire [        `LSBF_QUEUE_CNT_W-1:0] queue_count,
    input  wire [               `LSBF_TS_W-1:0] late_ts,
    input  wire [         `LSBF_LATE_CMD_W-1:0] late_info,
    input  wire                                 ev_cancel,
    input  wire [        `LSBF_QUEUE_CNT_W-1:0] cancel_num,
    input  wire [              `LSBF_IRQ_W-1:0] hw_events,
    output wire                                 irq,
    output wire [              `LSBF_N_WIN-1:0] win_req,
    output wire                                 win_we,
    output wire [             `LSBF_ADDR_W-1:0] win_addr,
    output wire [             `LSBF_DATA_W-1:0] win_wdata,
    output wire [             `LSBF_DATA_W-1:0] win_wmask,
    input  wire [              `LSBF_N_WIN-1:0] win_ack,
    input  wire [ `LSBF_DATA_W*`LSBF_N_WIN-1:0] win_rdata,
    input  wire [              `LSBF_N_WIN-1:0] win_err
);

  localparam DW = `LSBF_DATA_W;

  // Align the early copy of now
  // The time base sends now one cycle ahead, so this register holds now of
  // the current cycle for timestamp reads. The epoch stays one cycle ahead,
  // because a push is stamped with the epoch of the cycle it is presented in.
  reg [`LSBF_TS_W-1:0] now_cur_reg;

  always @(posedge clk) begin
    now_cur_reg <= now_reg;
  end

  // Track push progress
  wire push_start;
  wire push_done;
  wire push_refused;

  // Take each request once, in its first cycle
  reg  busy_reg;
  reg  ack_reg;
  wire start = reg_req && !busy_reg;
  wire wr_go = start && reg_we;
  wire rd_go = start && !reg_we;

  // Decode the window
  localparam NW = `LSBF_N_WIN;

  // Compare word addresses only
  // Every bound and register offset below is the address of a word, and the
  // upper bytes of a window's last word (0xBD to 0xBF, 0xDD to 0xDF) would
  // otherwise fall past its bound.
  wire [7:0] glb_off = {reg_addr[7:2], 2'b00};
  wire [5:0] beam_off = {reg_addr[5:2], 2'b00};
  wire [5:0] elem_off = {reg_addr[5:2], 2'b00};
  wire in_glb = reg_addr[`LSBF_WIN_GLB_BITS] == `LSBF_WIN_GLB;
  wire in_beam = reg_addr[`LSBF_WIN_BEAM_BITS] == `LSBF_WIN_BEAM;
  wire in_elem = reg_addr[`LSBF_WIN_ELEM_BITS] == `LSBF_WIN_ELEM;
  wire glb_adp = glb_off >= `LSBF_GLB_ADAPT_FIRST && glb_off <= `LSBF_GLB_ADAPT_LAST;
  wire glb_nav = glb_off >= `LSBF_GLB_NAV_FIRST && glb_off <= `LSBF_GLB_NAV_LAST;
  wire glb_ho = glb_off >= `LSBF_GLB_HO_FIRST;
  wire beam_adp = beam_off >= `LSBF_BREG_ADAPT_FIRST;
  wire elem_adp = elem_off >= `LSBF_EREG_ADAPT_FIRST;

  wire sel_glb = in_glb && !glb_adp && !glb_nav && !glb_ho;
  wire sel_beam = in_beam && !beam_adp;
  wire sel_elem = in_elem && !elem_adp;
  wire sel_coef = reg_addr[`LSBF_WIN_COEF_BITS] == `LSBF_WIN_COEF;

  wire [NW-1:0] sel_win;
  assign sel_win[`LSBF_WIN_ADP] = (in_glb && glb_adp) || (in_beam && beam_adp) ||
      (in_elem && elem_adp) || reg_addr[`LSBF_WIN_HW_BITS] == `LSBF_WIN_HW;
  assign sel_win[`LSBF_WIN_NAV] = in_glb && glb_nav;
  assign sel_win[`LSBF_WIN_HO] = in_glb && glb_ho;
  assign sel_win[`LSBF_WIN_MST] = reg_addr[`LSBF_WIN_MAST_BITS] == `LSBF_WIN_MAST;
  assign sel_win[`LSBF_WIN_TRN] = reg_addr[`LSBF_WIN_TRAIN_BITS] == `LSBF_WIN_TRAIN;
  assign sel_win[`LSBF_WIN_SNP] = reg_addr[`LSBF_WIN_SNAP_BITS] == `LSBF_WIN_SNAP;

  wire sel_any_win = sel_win != {NW{1'b0}};
  wire sel_none = !(sel_glb || sel_beam || sel_elem || sel_coef || sel_any_win);

  wire [DW-1:0] wmask = {
    {8{reg_wstrb[3]}}, {8{reg_wstrb[2]}}, {8{reg_wstrb[1]}}, {8{reg_wstrb[0]}}
  };

  // Collect window results
  wire glb_err;
  wire beam_err;
  wire elem_err;
  wire coef_err;
  wire coef_refused;
  wire shift_refused;
  wire [DW-1:0] glb_word;
  wire [DW-1:0] beam_word;
  wire [DW-1:0] elem_word;

  wire acc_err = sel_none || (sel_glb && glb_err) || (sel_beam && beam_err) ||
      (sel_elem && elem_err) || (sel_coef && coef_err);

  // Keep the written data for the interrupt registers, which take it a cycle later
  reg [`LSBF_IRQ_W-1:0] wdata_s1_reg;
  reg [`LSBF_IRQ_W-1:0] wmask_s1_reg;

  always @(posedge clk) begin
    if (wr_go) begin
      wdata_s1_reg <= reg_wdata[`LSBF_IRQ_W-1:0];
      wmask_s1_reg <= wmask[`LSBF_IRQ_W-1:0];
    end
  end

  // Connect interrupt register strobes
  wire int_stat_we;
  wire int_stat_en_we;
  wire int_sig_en_we;
  wire int_force_we;
  wire [`LSBF_IRQ_W-1:0] int_stat;
  wire [`LSBF_IRQ_W-1:0] int_stat_en;
  wire [`LSBF_IRQ_W-1:0] int_sig_en;

  lsbf_regs_glb #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP),
      .N_MAST(N_MAST)
  ) u_glb (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (wr_go && sel_glb),
      .rd_en         (rd_go && sel_glb),
      .addr          ({reg_addr[7:2], 2'b00}),
      .wdata         (reg_wdata),
      .wmask         (wmask),
      .err           (glb_err),
      .rd_word       (glb_word),
      .ts_now        (now_cur_reg),
      .epoch_next    (epoch_reg),
      .frame_next    (frame_next),
      .load_done     (load_done),
      .cfg_frame_len (cfg_frame_len),
      .cfg_load_value(cfg_load_value),
      .load_arm      (load_arm),
      .rx_rst        (rx_rst),
      .tx_rst        (tx_rst),
      .ctl_rst       (ctl_rst),
      .ctl_rst_start (ctl_rst_start),
      .ctrl_tx_en    (ctrl_tx_en),
      .ctrl_auto     (ctrl_auto),
      .treq_auto     (treq_auto),
      .elem_en       (elem_en),
      .cnt_clr       (cnt_clr),
      .master_sel    (master_sel),
      .shadow_state  (shadow_state),
      .beam_map      (beam_map),
      .sw_ctrl_we    (sw_ctrl_we),
      .sw_ready      (sw_ready),
      .sw_discard    (sw_discard),
      .sw_req_valid  (sw_req_valid),
      .sw_req_ready  (sw_req_ready),
      .sw_req_kind   (sw_req_kind),
      .sw_req_beam   (sw_req_beam),
      .sw_req_imm    (sw_req_imm),
      .sw_req_ts     (sw_req_ts),
      .sw_req_epoch  (sw_req_epoch),
      .sw_req_arg0   (sw_req_arg0),
      .sw_req_arg1   (sw_req_arg1),
      .rsp_valid     (rsp_valid),
      .rsp_src       (rsp_src),
      .rsp_refused   (rsp_refused),
      .rsp_reason    (rsp_reason),
      .rsp_now       (rsp_now),
      .rsp_ts        (rsp_ts),
      .queue_count   (queue_count),
      .late_ts       (late_ts),
      .late_info     (late_info),
      .ev_cancel     (ev_cancel),
      .cancel_num    (cancel_num),
      .push_start    (push_start),
      .push_done     (push_done),
      .push_refused  (push_refused),
      .int_stat      (int_stat),
      .int_stat_en   (int_stat_en),
      .int_sig_en    (int_sig_en),
      .int_stat_we   (int_stat_we),
      .int_stat_en_we(int_stat_en_we),
      .int_sig_en_we (int_sig_en_we),
      .int_force_we  (int_force_we)
  );

  lsbf_regs_beam #(
      .N_BEAM(N_BEAM)
  ) u_beam (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (wr_go && sel_beam),
      .we               (reg_we),
      .addr             ({reg_addr[7:2], 2'b00}),
      .wdata            (reg_wdata),
      .wmask            (wmask),
      .err              (beam_err),
      .rd_word          (beam_word),
      .mast_idx         (mast_idx),
      .tx_conj          (tx_conj),
      .beam_auto        (beam_auto),
      .train_slot       (train_slot),
      .out_sat_cnt      (out_sat_cnt),
      .nco_freq         (nco_freq),
      .nco_rate         (nco_rate),
      .nco_phase        (nco_phase),
      .shift_refused    (shift_refused),
      .shift_wr_en      (shift_wr_en),
      .shift_wr_bank    (shift_wr_bank),
      .shift_wr_beam    (shift_wr_beam),
      .shift_wr_data    (shift_wr_data),
      .shift_wr_tx_strb (shift_wr_tx_strb),
      .shift_wr_txg_data(shift_wr_txg_data),
      .shift_regs       (shift_regs),
      .txg_regs         (txg_regs),
      .gen_hold         (gen_hold),
      .master_sel       (master_sel),
      .shadow_state     (shadow_state)
  );

  lsbf_regs_elem #(
      .N_ELEM(N_ELEM)
  ) u_elem (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_go && sel_elem),
      .we         (reg_we),
      .addr       ({reg_addr[10:2], 2'b00}),
      .wdata      (reg_wdata),
      .wmask      (wmask),
      .err        (elem_err),
      .rd_word    (elem_word),
      .cfg_dc     (cfg_dc),
      .cfg_gain_i (cfg_gain_i),
      .cfg_gain_q (cfg_gain_q),
      .cfg_skew   (cfg_skew),
      .cfg_txcal_i(cfg_txcal_i),
      .cfg_txcal_q(cfg_txcal_q),
      .fs_cnt     (fs_cnt),
      .sat_cnt    (sat_cnt),
      .miss_cnt   (miss_cnt)
  );

  lsbf_regs_coef #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (wr_go && sel_coef),
      .rd_en       (rd_go && sel_coef),
      .addr        (reg_addr[13:2]),
      .wdata       (reg_wdata[`LSBF_COEF_FIELD]),
      .wstrb       (reg_wstrb[`LSBF_COEF_STRB_W-1:0]),
      .err         (coef_err),
      .wr_refused  (coef_refused),
      .master_sel  (master_sel),
      .shadow_state(shadow_state),
      .gen_hold    (gen_hold),
      .coef_wr_en  (coef_wr_en),
      .coef_wr_bank(coef_wr_bank),
      .coef_wr_beam(coef_wr_beam),
      .coef_wr_elem(coef_wr_elem),
      .coef_wr_tap (coef_wr_tap),
      .coef_wr_q   (coef_wr_q),
      .coef_wr_data(coef_wr_data),
      .coef_wr_strb(coef_wr_strb),
      .coef_rd_en  (coef_rd_en),
      .coef_rd_bank(coef_rd_bank),
      .coef_rd_beam(coef_rd_beam),
      .coef_rd_elem(coef_rd_elem),
      .coef_rd_tap (coef_rd_tap),
      .coef_rd_q   (coef_rd_q)
  );

  lsbf_irq u_irq (
      .clk        (clk),
      .rst_n      (rst_n),
      .hw_events  (hw_events),
      .stat_we    (int_stat_we),
      .stat_en_we (int_stat_en_we),
      .sig_en_we  (int_sig_en_we),
      .force_we   (int_force_we),
      .wdata      (wdata_s1_reg[`LSBF_IRQ_W-1:0]),
      .wmask      (wmask_s1_reg[`LSBF_IRQ_W-1:0]),
      .int_stat   (int_stat),
      .int_stat_en(int_stat_en),
      .int_sig_en (int_sig_en),
      .irq        (irq)
  );

  // Acknowledge a write two cycles after it starts, when it takes effect
  // Strobes that leave the block (counter clear, shadow control, coefficient
  // and shift writes) are registered once, and the beam state and the banks
  // judge them in the cycle after, so every write of the block waits for that
  // judgement to keep one write latency.
  wire wr_shadow = sel_glb && glb_off == `LSBF_REG_SHADOW_CTRL;

  reg late_reg;
  reg late_err_reg;
  reg late_shadow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg        <= 1'b0;
      late_err_reg    <= 1'b0;
      late_shadow_reg <= 1'b0;
    end else begin
      late_reg        <= wr_go && !push_start && !sel_any_win;
      late_err_reg    <= acc_err;
      late_shadow_reg <= wr_shadow && !acc_err;
    end
  end

  // Pipeline own reads over two stages
  reg [DW-1:0] glb_s1_reg;
  reg [DW-1:0] beam_s1_reg;
  reg [DW-1:0] elem_s1_reg;
  reg rd_s1_valid_reg;
  reg err_s1_reg;
  reg [DW-1:0] word_s2_reg;
  reg rd_s2_valid_reg;
  reg err_s2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_s1_valid_reg <= 1'b0;
      rd_s2_valid_reg <= 1'b0;
      err_s1_reg      <= 1'b0;
      err_s2_reg      <= 1'b0;
    end else begin
      rd_s1_valid_reg <= rd_go && !sel_any_win && !(sel_coef && !acc_err);
      rd_s2_valid_reg <= rd_s1_valid_reg;
      if (rd_go) err_s1_reg <= acc_err;
      if (rd_s1_valid_reg) err_s2_reg <= err_s1_reg;
    end
  end

  // Select per window, then merge
  always @(posedge clk) begin
    if (rd_go) begin
      glb_s1_reg  <= sel_glb ? glb_word : {DW{1'b0}};
      beam_s1_reg <= sel_beam ? beam_word : {DW{1'b0}};
      elem_s1_reg <= sel_elem ? elem_word : {DW{1'b0}};
    end
    if (rd_s1_valid_reg) begin
      word_s2_reg <= err_s1_reg ? {DW{1'b0}} : (glb_s1_reg | beam_s1_reg | elem_s1_reg);
    end
  end

  // Wait for the bank's data on coefficient reads
  reg coef_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      coef_wait_reg <= 1'b0;
    end else if (rd_go && sel_coef && !acc_err) begin
      coef_wait_reg <= 1'b1;
    end else if (coef_rd_valid) begin
      coef_wait_reg <= 1'b0;
    end
  end

  wire coef_done = coef_wait_reg && coef_rd_valid;

  // Present window requests from registers until the window acknowledges
  reg [NW-1:0] win_req_reg;
  reg win_we_reg;
  reg [`LSBF_ADDR_W-1:0] win_addr_reg;
  reg [DW-1:0] win_wdata_reg;
  reg [DW-1:0] win_wmask_reg;
  reg [DW-1:0] win_pick_data;
  reg win_pick_err;
  integer w;

  wire win_done = (win_ack & win_req_reg) != {NW{1'b0}};

  always @* begin
    win_pick_data = {DW{1'b0}};
    win_pick_err  = 1'b0;
    for (w = 0; w < NW; w = w + 1) begin
      if (win_req_reg[w]) begin
        win_pick_data = win_pick_data | win_rdata[w*DW+:DW];
        win_pick_err  = win_pick_err | win_err[w];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_req_reg <= {NW{1'b0}};
    end else if (start && sel_any_win) begin
      win_req_reg <= sel_win;
    end else if (win_done) begin
      win_req_reg <= {NW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (start && sel_any_win) begin
      win_we_reg    <= reg_we;
      win_addr_reg  <= {reg_addr[`LSBF_ADDR_WORD], 2'b00};
      win_wdata_reg <= reg_wdata;
      win_wmask_reg <= wmask;
    end
  end

  // Hold a window's read data one cycle more, so that a read returns the
  // values of the same cycle relative to RVALID as from the block's own registers
  reg win_rd_reg;
  reg [DW-1:0] win_rd_data_reg;
  reg win_rd_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_rd_reg <= 1'b0;
    end else begin
      win_rd_reg <= win_done && !win_we_reg;
    end
  end

  always @(posedge clk) begin
    if (win_done) begin
      win_rd_data_reg <= win_pick_err ? {DW{1'b0}} : win_pick_data;
      win_rd_err_reg  <= win_pick_err;
    end
  end

  // Register the acknowledge and its data
  reg [DW-1:0] rdata_reg;
  reg err_reg;
  wire [DW-1:0] coef_word = {{(DW - `LSBF_COEF_W) {1'b0}}, coef_rd_data};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      rdata_reg <= {DW{1'b0}};
    end else begin
      if (ack_reg) busy_reg <= 1'b0;
      else if (start) busy_reg <= 1'b1;

      ack_reg <= 1'b1;
      if (late_reg) begin
        err_reg <= late_err_reg || (late_shadow_reg && sw_ctrl_err) || coef_refused || shift_refused;
      end else if (win_done && win_we_reg) begin
        err_reg <= win_pick_err;
      end else if (win_rd_reg) begin
        err_reg   <= win_rd_err_reg;
        rdata_reg <= win_rd_data_reg;
      end else if (rd_s2_valid_reg) begin
        err_reg   <= err_s2_reg;
        rdata_reg <= word_s2_reg;
      end else if (coef_done) begin
        err_reg   <= 1'b0;
        rdata_reg <= coef_word;
      end else if (push_done) begin
        err_reg <= push_refused;
      end else begin
        ack_reg <= 1'b0;
      end
    end
  end

  assign win_req   = win_req_reg;
  assign win_we    = win_we_reg;
  assign win_addr  = win_addr_reg;
  assign win_wdata = win_wdata_reg;
  assign win_wmask = win_wmask_reg;

  assign reg_ack   = ack_reg;
  assign reg_err   = err_reg;
  assign reg_rdata = rdata_reg;

endmodule
