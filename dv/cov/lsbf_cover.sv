// Landshut-BF cover points

`include "lsbf_defs.vh"

// Timed commands: source, kind and outcome, the queue and the sample a handover switches on
module lsbf_sequencer_cover #(
    parameter N_BEAM = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctl_rst_start,
    input logic                         load_done,
    input logic [       `LSBF_TS_W-1:0] ts_now,
    input logic [                  2:0] req_ready,
    input logic [  3*`LSBF_KIND_W-1:0] req_kind,
    input logic                         rsp_valid,
    input logic [                  1:0] rsp_src,
    input logic [   `LSBF_REASON_W-1:0] rsp_reason,
    input logic [       `LSBF_TS_W-1:0] rsp_now,
    input logic [       `LSBF_TS_W-1:0] rsp_ts,
    input logic [           N_BEAM-1:0] apply_swap,
    input logic [           N_BEAM-1:0] apply_nco,
    input logic                         apply_map,
    input logic [`LSBF_QUEUE_CNT_W-1:0] queue_count
);

  localparam int TS_W = `LSBF_TS_W;
  localparam int DEPTH = `LSBF_QUEUE_DEPTH;
  localparam int APPLY_LEAD = `LSBF_APPLY_LEAD;
  localparam int D_MIN = `LSBF_D_MIN;
  localparam logic [1:0] SW = `LSBF_SRC_SW;
  localparam logic [1:0] HO = `LSBF_SRC_HO;
  localparam logic [1:0] TRK = `LSBF_SRC_TRK;
  localparam logic [1:0] SWAP = `LSBF_KIND_SWAP;
  localparam logic [1:0] NCO = `LSBF_KIND_NCO;
  localparam logic [1:0] MAP = `LSBF_KIND_MAP;

  // Index of a source and kind pair in the hit vectors
  function automatic int pair(logic [1:0] src, logic [1:0] kind);
    return 4 * src + kind;
  endfunction

  logic [1:0] take_kind_reg;
  logic [TS_W-1:0] entry_ts_reg[DEPTH];
  logic [1:0] entry_src_reg[DEPTH];
  logic [1:0] entry_kind_reg[DEPTH];
  logic [DEPTH-1:0] entry_valid_reg;
  logic [15:0] accepted;
  logic [15:0] late;
  logic [15:0] applied;
  logic [DEPTH-1:0] due;
  logic handover_with_swap;
  logic late_by_one;
  logic any_apply;
  int free;

  // Kind of the command taken, judged a cycle later
  always_ff @(posedge clk) begin
    take_kind_reg <= req_ready[HO] ? req_kind[2*HO+:2] :
        req_ready[TRK] ? req_kind[2*TRK+:2] : req_kind[2*SW+:2];
  end

  // Judgements
  always_comb begin
    accepted = '0;
    late = '0;
    if (rsp_valid && rsp_reason == `LSBF_REASON_NONE) accepted[pair(rsp_src, take_kind_reg)] = 1'b1;
    if (rsp_valid && rsp_reason == `LSBF_REASON_LATE) late[pair(rsp_src, take_kind_reg)] = 1'b1;
  end

  assign late_by_one = rsp_valid && rsp_reason == `LSBF_REASON_LATE &&
      rsp_ts == rsp_now + TS_W'(D_MIN - 1);
  assign any_apply = apply_swap != '0 || apply_nco != '0 || apply_map;

  // Entries that leave the queue in this cycle
  always_comb begin
    applied = '0;
    due = '0;
    handover_with_swap = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (any_apply && entry_valid_reg[i] && entry_ts_reg[i] == ts_now + TS_W'(APPLY_LEAD)) begin
        due[i] = 1'b1;
        applied[pair(entry_src_reg[i], entry_kind_reg[i])] = 1'b1;
      end
    end
    handover_with_swap = applied[pair(HO, MAP)] && apply_swap != '0;
  end

  // First slot of the mirror free for an accepted entry
  always_comb begin
    free = DEPTH;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!entry_valid_reg[i] || due[i]) free = i;
    end
  end

  // Mirror the accepted entries until they are applied or cancelled
  always_ff @(posedge clk) begin
    if (!rst_n || ctl_rst_start || load_done) begin
      entry_valid_reg <= '0;
    end else begin
      entry_valid_reg <= entry_valid_reg & ~due;
      if (accepted != '0 && free < DEPTH) begin
        entry_valid_reg[free] <= 1'b1;
        entry_ts_reg[free] <= rsp_ts;
        entry_src_reg[free] <= rsp_src;
        entry_kind_reg[free] <= take_kind_reg;
      end
    end
  end

  // Each kind from each source that sends it, applied, and late where a source can be late
  c_sw_swap_applied : cover property (@(posedge clk) disable iff (!rst_n) applied[pair(SW, SWAP)]);
  c_sw_nco_applied : cover property (@(posedge clk) disable iff (!rst_n) applied[pair(SW, NCO)]);
  c_sw_map_applied : cover property (@(posedge clk) disable iff (!rst_n) applied[pair(SW, MAP)]);
  c_ho_swap_applied : cover property (@(posedge clk) disable iff (!rst_n) applied[pair(HO, SWAP)]);
  c_ho_map_applied : cover property (@(posedge clk) disable iff (!rst_n) applied[pair(HO, MAP)]);
  c_trk_nco_applied : cover property (@(posedge clk) disable iff (!rst_n) applied[pair(TRK, NCO)]);
  c_sw_swap_late : cover property (@(posedge clk) disable iff (!rst_n) late[pair(SW, SWAP)]);
  c_sw_nco_late : cover property (@(posedge clk) disable iff (!rst_n) late[pair(SW, NCO)]);
  c_sw_map_late : cover property (@(posedge clk) disable iff (!rst_n) late[pair(SW, MAP)]);

  // The scheduler times a swap at least 32 samples ahead and its map commands at a boundary it
  // has planned for, and the tracker posts within 64 cycles a load timed 256 or more ahead, so
  // neither can be late. Those points are checked as never hit.
  a_handover_never_late : assert property (@(posedge clk) disable iff (!rst_n)
      !late[pair(HO, SWAP)] && !late[pair(HO, MAP)]);
  a_tracker_never_late : assert property (@(posedge clk) disable iff (!rst_n) !late[pair(TRK, NCO)]);

  // Boundaries of the queue
  c_late_by_one_cycle : cover property (@(posedge clk) disable iff (!rst_n) late_by_one);
  c_queue_full : cover property (@(posedge clk) disable iff (!rst_n) queue_count == DEPTH);
  c_refused_full : cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_reason == `LSBF_REASON_FULL);

  // A handover's map command and a bank swap on one sample
  c_handover_with_swap : cover property (@(posedge clk) disable iff (!rst_n) handover_with_swap);

endmodule

bind lsbf_sequencer lsbf_sequencer_cover #(
    .N_BEAM(N_BEAM)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_rst_start(ctl_rst_start),
    .load_done    (load_done),
    .ts_now       (ts_now),
    .req_ready    (req_ready),
    .req_kind     (req_kind),
    .rsp_valid    (rsp_valid),
    .rsp_src      (rsp_src),
    .rsp_reason   (rsp_reason),
    .rsp_now      (rsp_now),
    .rsp_ts       (rsp_ts),
    .apply_swap   (apply_swap),
    .apply_nco    (apply_nco),
    .apply_map    (apply_map),
    .queue_count  (queue_count)
);

// Navigation stall: the predictor coasts, then alarms
module lsbf_geometry_cover (
    input logic clk,
    input logic rst_n,
    input logic ctl_rst,
    input logic geo_stale,
    input logic geo_alarm
);

  logic alarm_reg;
  logic coast_reg;

  // Remember a coast that the alarm follows
  always_ff @(posedge clk) begin
    alarm_reg <= geo_alarm;
    if (!rst_n || ctl_rst || !geo_stale) coast_reg <= 1'b0;
    else if (!geo_alarm) coast_reg <= 1'b1;
  end

  c_coast_then_alarm : cover property (@(posedge clk) disable iff (!rst_n)
      geo_alarm && !alarm_reg && coast_reg);

endmodule

bind lsbf_geometry lsbf_geometry_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctl_rst  (ctl_rst),
    .geo_stale(geo_stale),
    .geo_alarm(geo_alarm)
);

// Element inputs: a dead element and saturation
module lsbf_ingest_cover #(
    parameter N_ELEM = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rx_rst,
    input logic [N_ELEM-1:0] s_elem_tvalid,
    input logic [N_ELEM-1:0] elem_en,
    input logic              sat_event
);

  // Missing samples in a row that make an element dead
  localparam int DEAD_RUN = 1000;

  int missed[N_ELEM];
  logic [N_ELEM-1:0] dead;

  // Count the samples each enabled element misses while another delivers
  always_ff @(posedge clk) begin
    for (int e = 0; e < N_ELEM; e++) begin
      if (!rst_n || rx_rst || !elem_en[e] || s_elem_tvalid[e]) missed[e] <= 0;
      else if (s_elem_tvalid != '0 && missed[e] < DEAD_RUN) missed[e] <= missed[e] + 1;
    end
  end

  always_comb begin
    for (int e = 0; e < N_ELEM; e++) dead[e] = missed[e] == DEAD_RUN;
  end

  c_dead_element : cover property (@(posedge clk) disable iff (!rst_n) dead != '0);
  c_input_saturation : cover property (@(posedge clk) disable iff (!rst_n) sat_event);

endmodule

bind lsbf_ingest lsbf_ingest_cover #(
    .N_ELEM(N_ELEM)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_rst       (rx_rst),
    .s_elem_tvalid(s_elem_tvalid),
    .elem_en      (elem_en),
    .sat_event    (sat_event)
);

// Each reset on its own in traffic, with an access in the first cycle after it
module lsbf_reset_cover (
    input logic clk,
    input logic rst_n,
    input logic rx_rst,
    input logic tx_rst,
    input logic ctl_rst,
    input logic traffic,
    input logic access
);

  localparam int RSTN = 0;
  localparam int RX = 1;
  localparam int TX = 2;
  localparam int CTL = 3;

  logic [3:0] active;
  logic [3:0] active_reg;
  logic [3:0] alone_reg;
  logic [3:0] hit;

  assign active = {ctl_rst && rst_n, tx_rst && rst_n, rx_rst && rst_n, !rst_n};

  // A run counts when it starts in traffic and no other reset overlaps it. The receive and
  // transmit runs that follow rst_n overlap each other, so they never count.
  always_ff @(posedge clk) begin
    active_reg <= active;
    for (int k = 0; k < 4; k++) begin
      if (active[k] && !active_reg[k]) alone_reg[k] <= traffic && (active & ~(4'd1 << k)) == '0;
      else if (active[k] && (active & ~(4'd1 << k)) != '0) alone_reg[k] <= 1'b0;
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) hit[k] = active_reg[k] && !active[k] && alone_reg[k] && access;
  end

  c_rst_n_alone : cover property (@(posedge clk) hit[RSTN]);
  c_rx_reset_alone : cover property (@(posedge clk) hit[RX]);
  c_tx_reset_alone : cover property (@(posedge clk) hit[TX]);
  c_ctl_reset_alone : cover property (@(posedge clk) hit[CTL]);

endmodule

// Traffic and accesses are taken at the block's ports, above the register block
bind lsbf_regs lsbf_reset_cover u_reset_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .rx_rst (rx_rst),
    .tx_rst (tx_rst),
    .ctl_rst(ctl_rst),
    .traffic(lsbf_top.s_elem_tvalid != '0 || lsbf_top.s_tx_tvalid != '0),
    .access (lsbf_top.s_axil_awvalid || lsbf_top.s_axil_arvalid)
);
