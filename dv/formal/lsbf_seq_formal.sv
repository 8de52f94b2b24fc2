// Sequencer proof harness

`include "lsbf_defs.vh"

module lsbf_seq_formal #(
    parameter N_BEAM = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    frame_sync,
    input logic [            31:0] cfg_frame_len,
    input logic [  `LSBF_TS_W-1:0] cfg_load_value,
    input logic                    load_arm,
    input logic                    ctl_request,
    input logic [             2:0] req_valid,
    input logic [             2:0] req_epoch,
    input logic [             5:0] req_kind,
    input logic [             5:0] req_beam,
    input logic [             2:0] req_imm,
    input logic [3*`LSBF_TS_W-1:0] req_ts,
    input logic [            95:0] req_arg0,
    input logic [            95:0] req_arg1,
    input logic                    sw_ctrl_we,
    input logic [             3:0] sw_ready,
    input logic [             3:0] sw_discard,
    input logic [      N_BEAM-1:0] gen_ready,
    input logic [      N_BEAM-1:0] gen_hold,
    input logic [      N_BEAM-1:0] ho_discard
);

  localparam int RST_LEN = `LSBF_RST_LEN;

  logic [4:0] ctl_left_q;
  logic ctl_rst;
  logic ctl_rst_start;

  logic [`LSBF_TS_W-1:0] ts_now, load_delta, frame_last, frame_next;
  logic load_pending, load_done, frame_boundary;
  logic epoch_seq;
  logic [`LSBF_TS_W-1:0] now_seq;
  logic ctl_free;
  logic [2:0] req_ready;
  logic rsp_valid, rsp_refused;
  logic [1:0] rsp_src;
  logic [2:0] rsp_reason;
  logic [`LSBF_TS_W-1:0] rsp_now, rsp_ts, late_ts;
  logic [2*N_BEAM-1:0] shadow_state;
  logic [N_BEAM-1:0] swap_queued, swap_cancel, apply_swap, apply_nco, master_sel;
  logic [32*N_BEAM-1:0] apply_freq, apply_rate;
  logic apply_map, swap_done, sw_ctrl_err;
  logic [27:0] apply_map_word, beam_map;
  logic [4:0] queue_count, cancel_num;
  logic ev_late, ev_full, ev_swap_refused, ev_invalid, ev_cancel;
  logic [17:0] late_info;

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Keep the time base clear of its wrap, which the 64-bit count never reaches
  always_comb begin
    assume (!cfg_load_value[`LSBF_TS_W-1]);
    assume (!ts_now[`LSBF_TS_W-1]);
  end

  // Keep the frame length within the small time base's half-width adders
  // The 32-bit length always fits the 32-bit halves of the full time base,
  // where the boundary adds are exact.
  always_comb begin
    assume (cfg_frame_len < 32'(1 << (`LSBF_TS_W / 2 - 1)));
  end

  // Run a control reset as the register block does
  assign ctl_rst_start = rst_n && ctl_request && (ctl_left_q == '0);
  assign ctl_rst = ctl_rst_start || (ctl_left_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_left_q <= '0;
    end else if (ctl_rst_start) begin
      ctl_left_q <= 5'(RST_LEN - 1);
    end else if (ctl_left_q != '0) begin
      ctl_left_q <= ctl_left_q - 1'b1;
    end
  end

  lsbf_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_sync    (frame_sync),
      .cfg_frame_len (cfg_frame_len),
      .cfg_load_value(cfg_load_value),
      .load_arm      (load_arm),
      .now_seq       (now_seq),
      .epoch_seq     (epoch_seq),
      .now_reg       (ts_now),
      .load_pending  (load_pending),
      .load_done     (load_done),
      .load_delta    (load_delta),
      .frame_boundary(frame_boundary),
      .frame_last    (frame_last),
      .frame_next    (frame_next)
  );

  lsbf_sequencer #(
      .N_BEAM(N_BEAM)
  ) u_sequencer (
      .clk            (clk),
      .iv_known       ('0),
      .iv_before      ('0),
      .iv_last        ('0),
      .iv_after       ('0),
      .apply_hit      (),
      .rst_n          (rst_n),
      .ctl_rst        (ctl_rst),
      .ctl_rst_start  (ctl_rst_start),
      .now_seq        (now_seq),
      .epoch_seq      (epoch_seq),
      .frame_sync     (frame_sync),
      .load_arm       (load_arm),
      .load_pending   (load_pending),
      .load_done      (load_done),
      .req_valid      (req_valid),
      .req_epoch      (req_epoch),
      .req_ready      (req_ready),
      .req_kind       (req_kind),
      .req_beam       (req_beam),
      .req_imm        (req_imm),
      .req_ts         (req_ts),
      .req_arg0       (req_arg0),
      .req_arg1       (req_arg1),
      .rsp_valid      (rsp_valid),
      .rsp_src        (rsp_src),
      .rsp_refused    (rsp_refused),
      .rsp_reason     (rsp_reason),
      .rsp_now        (rsp_now),
      .rsp_ts         (rsp_ts),
      .shadow_state   (shadow_state),
      .swap_queued    (swap_queued),
      .swap_cancel    (swap_cancel),
      .ctl_free       (ctl_free),
      .apply_swap     (apply_swap),
      .apply_nco      (apply_nco),
      .apply_freq     (apply_freq),
      .apply_rate     (apply_rate),
      .apply_map      (apply_map),
      .apply_map_word (apply_map_word),
      .queue_count    (queue_count),
      .ev_late        (ev_late),
      .ev_full        (ev_full),
      .ev_swap_refused(ev_swap_refused),
      .ev_invalid     (ev_invalid),
      .ev_cancel      (ev_cancel),
      .cancel_num     (cancel_num),
      .late_ts        (late_ts),
      .late_info      (late_info)
  );

  lsbf_beam_state #(
      .N_BEAM(N_BEAM)
  ) u_beam_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_free      (ctl_free),
      .sw_ctrl_we    (sw_ctrl_we),
      .sw_ready      (sw_ready),
      .sw_discard    (sw_discard),
      .sw_ctrl_err   (sw_ctrl_err),
      .gen_ready     (gen_ready),
      .gen_hold      (gen_hold),
      .ho_discard    (ho_discard),
      .swap_queued   (swap_queued),
      .swap_cancel   (swap_cancel),
      .apply_swap    (apply_swap),
      .apply_map     (apply_map),
      .apply_map_word(apply_map_word),
      .master_sel    (master_sel),
      .shadow_state  (shadow_state),
      .beam_map      (beam_map),
      .swap_done     (swap_done)
  );

endmodule
