// Proved properties and their simulation twins

`include "lsbf_defs.vh"

// Each property is written twice: as immediate assertions for the proofs, which
// take no sequences, and as concurrent assertions that run with every test.

module lsbf_seq_apply_sva #(
    parameter N_BEAM = 4,
    parameter ENT_W  = 133
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               ctl_rst_start,
    input logic [             `LSBF_TS_W-1:0] ts_now,
    input logic                               frame_sync,
    input logic                               load_arm,
    input logic                               load_pending,
    input logic                               load_done,
    input logic [                        2:0] req_ready,
    input logic [         3*`LSBF_KIND_W-1:0] req_kind,
    input logic [                        5:0] req_beam,
    input logic [                        2:0] req_imm,
    input logic [           3*`LSBF_TS_W-1:0] req_ts,
    input logic [         3*`LSBF_DATA_W-1:0] req_arg0,
    input logic [         3*`LSBF_DATA_W-1:0] req_arg1,
    input logic                               accept,
    input logic [             `LSBF_TS_W-1:0] take_ts,
    input logic                               ins_valid_reg,
    input logic [                  ENT_W-1:0] ins_entry_reg,
    input logic [      `LSBF_QUEUE_DEPTH-1:0] queue_valid_reg,
    input logic [`LSBF_QUEUE_DEPTH*ENT_W-1:0] queue_entry_reg,
    input logic [                 N_BEAM-1:0] apply_swap,
    input logic [                 N_BEAM-1:0] apply_nco,
    input logic [    `LSBF_FREQ_W*N_BEAM-1:0] apply_freq,
    input logic [    `LSBF_RATE_W*N_BEAM-1:0] apply_rate,
    input logic                               apply_map,
    input logic [            `LSBF_MAP_W-1:0] apply_map_word,
    input logic                               rsp_valid,
    input logic                               rsp_refused,
    input logic [         `LSBF_REASON_W-1:0] rsp_reason
);

  localparam int TS_W = `LSBF_TS_W;
  localparam int DEPTH = `LSBF_QUEUE_DEPTH;
  localparam int FREQ_W = `LSBF_FREQ_W;
  localparam int RATE_W = `LSBF_RATE_W;
  localparam int MAP_W = `LSBF_MAP_W;
  localparam int ARG_W = `LSBF_DATA_W;
  localparam int APPLY_LEAD = `LSBF_APPLY_LEAD;
  localparam int D_MIN = `LSBF_D_MIN;

  // Entry fields: timestamp, one-hot operation (swap, NCO, map), beam, arguments
  localparam int OP = TS_W;
  localparam int BEAM = TS_W + 3;
  localparam int ARG0 = TS_W + 5;
  localparam int ARG1 = ARG0 + ARG_W;

  logic ctl_seen_q;
  logic load_next;
  logic cancel_all;
  logic take;
  logic take_imm;
  logic [TS_W-1:0] take_ts_given;
  logic [ENT_W-1:0] take_entry;
  logic late_rule;

  // Cancel in the second cycle of a control reset, and hold the applies of a cycle in which a
  // timestamp load will be pending
  always_ff @(posedge clk) begin
    ctl_seen_q <= rst_n && ctl_rst_start;
  end

  assign cancel_all = load_done || ctl_seen_q;
  assign load_next  = (frame_sync && load_arm && !load_pending) || (load_pending && !load_done);

  // Form the taken command from the granted source's request, as the entry stores it
  always_comb begin
    take = req_ready != '0;
    take_imm = 1'b0;
    take_ts_given = '0;
    take_entry = '0;
    for (int src = 0; src < 3; src++) begin
      if (req_ready[src]) begin
        logic [`LSBF_KIND_W-1:0] kind;
        kind = req_kind[src*`LSBF_KIND_W+:`LSBF_KIND_W];
        take_imm = req_imm[src];
        take_ts_given = req_ts[src*TS_W+:TS_W];
        // An immediate swap may be moved past a measurement interval, which the
        // sequencer checker judges, so its timestamp is taken as given there
        if (!req_imm[src]) begin
          take_entry[TS_W-1:0] = req_ts[src*TS_W+:TS_W];
        end else if (kind == `LSBF_KIND_SWAP) begin
          take_entry[TS_W-1:0] = take_ts;
        end else begin
          take_entry[TS_W-1:0] = ts_now + TS_W'(D_MIN);
        end
        take_entry[OP+:3] = {
          kind == `LSBF_KIND_MAP, kind == `LSBF_KIND_NCO, kind == `LSBF_KIND_SWAP
        };
        take_entry[BEAM+:2] = req_beam[src*2+:2];
        take_entry[ARG0+:ARG_W] = req_arg0[src*ARG_W+:ARG_W];
        take_entry[ARG1+:ARG_W] = req_arg1[src*ARG_W+:ARG_W];
      end
    end
  end

  // A timed command earlier than now + D_MIN is late
  assign late_rule = take && !take_imm &&
      ({1'b0, take_ts_given} < {1'b0, ts_now} + (TS_W + 1)'(D_MIN));

  // Pass every signal a function reads as an argument
  // Inside a function called from a concurrent assertion the simulator reads ports and
  // the checker's own signals at their values after the clock edge, and only arguments
  // at their sampled values. A port read in the body is a cycle late against the rest.
  logic [ENT_W+DEPTH*(ENT_W+1):0] store;
  logic [N_BEAM*(2+FREQ_W+RATE_W)+MAP_W:0] apply_out;

  assign store = {ins_valid_reg, ins_entry_reg, queue_valid_reg, queue_entry_reg};
  assign apply_out = {apply_swap, apply_nco, apply_freq, apply_rate, apply_map, apply_map_word};

  // Whether an entry is still held, in the insert register or the queue
  function automatic logic held(input logic [ENT_W-1:0] entry,
                                input logic [ENT_W+DEPTH*(ENT_W+1):0] state);
    logic [DEPTH*ENT_W-1:0] entries;
    logic [DEPTH-1:0] valid;
    logic found;
    entries = state[DEPTH*ENT_W-1:0];
    valid = state[DEPTH*ENT_W+:DEPTH];
    found = state[ENT_W+DEPTH*(ENT_W+1)] && state[DEPTH*(ENT_W+1)+:ENT_W] == entry;
    for (int i = 0; i < DEPTH; i++) begin
      found = found || (valid[i] && entries[i*ENT_W+:ENT_W] == entry);
    end
    return found;
  endfunction

  // Whether an entry leaves the queue in this cycle, to apply in the next one at now = T - A
  function automatic logic due(input logic [ENT_W-1:0] entry, input logic [TS_W-1:0] now,
                               input logic hold, input logic cancel);
    return !hold && !cancel && entry[TS_W-1:0] == now + TS_W'(APPLY_LEAD + 1);
  endfunction

  // Whether the apply outputs of this cycle carry an entry, and its values when no later
  // command of the same target and timestamp overrides them
  function automatic logic applied(input logic [ENT_W-1:0] entry, input logic overridden,
                                   input logic [N_BEAM*(2+FREQ_W+RATE_W)+MAP_W:0] outputs);
    logic [N_BEAM-1:0] swap;
    logic [N_BEAM-1:0] nco;
    logic [FREQ_W*N_BEAM-1:0] freq;
    logic [RATE_W*N_BEAM-1:0] rate;
    logic map;
    logic [MAP_W-1:0] map_word;
    logic [N_BEAM-1:0] mask;
    logic [1:0] beam;
    logic ok;
    {swap, nco, freq, rate, map, map_word} = outputs;
    mask = entry[ARG0+:N_BEAM];
    beam = entry[BEAM+:2];
    ok   = 1'b1;
    if (entry[OP]) begin
      ok = (swap & mask) == mask;
    end
    if (entry[OP+1]) begin
      ok = nco[beam] && (overridden ||
          (freq[beam*FREQ_W+:FREQ_W] == entry[ARG0+:FREQ_W] &&
           rate[beam*RATE_W+:RATE_W] == entry[ARG1+:RATE_W]));
    end
    if (entry[OP+2]) begin
      ok = map && (overridden || map_word == entry[ARG0+:MAP_W]);
    end
    return ok;
  endfunction

  // Whether two entries set the same map or NCO at the same time
  function automatic logic same_target(input logic [ENT_W-1:0] one, input logic [ENT_W-1:0] other);
    return one[TS_W-1:0] == other[TS_W-1:0] && ((one[OP+2] && other[OP+2]) ||
        (one[OP+1] && other[OP+1] && one[BEAM+:2] == other[BEAM+:2]));
  endfunction

  // Whether a new command overrides an entry
  function automatic logic overrides(input logic [ENT_W-1:0] entry);
    return accept && same_target(take_entry, entry);
  endfunction

`ifdef FORMAL
  // The proof follows one accepted command of its own choice, picked by this free input
  logic watch;
  logic armed_q;
  logic overridden_q;
  logic late_q;
  logic [ENT_W-1:0] watched_q;
  logic watched_due;
  logic check_q;
  logic check_overridden_q;
  logic [ENT_W-1:0] check_q_entry;

  assign watched_due = armed_q && due(watched_q, ts_now, load_next, cancel_all);

  // Whether another entry of the same target follows the last copy of the watched one
  function automatic logic followed(input logic [ENT_W-1:0] entry);
    logic seen;
    logic found;
    seen  = 1'b0;
    found = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (queue_valid_reg[i] && queue_entry_reg[i*ENT_W+:ENT_W] == entry) begin
        seen  = 1'b1;
        found = 1'b0;
      end else if (seen && queue_valid_reg[i] && same_target(
              queue_entry_reg[i*ENT_W+:ENT_W], entry
          )) begin
        found = 1'b1;
      end
    end
    if (ins_valid_reg && ins_entry_reg == entry) begin
      found = 1'b0;
    end else if (seen && ins_valid_reg && same_target(ins_entry_reg, entry)) begin
      found = 1'b1;
    end
    return found;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      late_q  <= 1'b0;
      check_q <= 1'b0;
    end else begin
      late_q <= late_rule;
      check_q <= watched_due;
      check_q_entry <= watched_q;
      check_overridden_q <= overridden_q;
      if (armed_q && (watched_due || cancel_all)) begin
        armed_q <= 1'b0;
      end else if (!armed_q && accept && watch) begin
        armed_q      <= 1'b1;
        watched_q    <= take_entry;
        overridden_q <= 1'b0;
      end else if (armed_q && overrides(watched_q)) begin
        overridden_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_late_refused : assert (!late_rule || !accept);
      f_held : assert (!armed_q || held(watched_q, store));
      f_not_passed :
      assert (!armed_q || load_pending ||
              {1'b0, watched_q[TS_W-1:0]} >= {1'b0, ts_now} + (TS_W + 1)'(APPLY_LEAD + 1));
      f_applied_on_time :
      assert (!check_q || applied(check_q_entry, check_overridden_q, apply_out));
      f_stable_order : assert (!armed_q || overridden_q || !followed(watched_q));
    end
    if (rst_n && late_q) begin
      f_late_reported :
      assert (rsp_valid && rsp_refused &&
              (rsp_reason == `LSBF_REASON_LATE || rsp_reason == `LSBF_REASON_INVALID ||
               rsp_reason == `LSBF_REASON_STALE));
    end
  end
`else
  // Keep the reset history, so a check leaves out only the first cycle of a reset
  logic [1:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= rst_n;
  end

  // Refuse and report late commands
  a_late_refused :
  assert property (@(posedge clk) disable iff (!rst_n) late_rule |-> !accept);

  a_late_reported :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) late_rule |=>
      rsp_valid && rsp_refused &&
      (rsp_reason == `LSBF_REASON_LATE || rsp_reason == `LSBF_REASON_INVALID ||
               rsp_reason == `LSBF_REASON_STALE));

  // Apply nothing but live entries that leave the queue
  // An entry held at a cancel is dead from then on, found by its value, until a command of the
  // same value is accepted again. The apply outputs of a cycle may carry only the live entries
  // that left the queue in the cycle before, so a cancelled entry never lands, even where a
  // later time base reaches its timestamp, and an entry that is not yet due stays out.
  logic dead[logic [ENT_W-1:0]];
  logic [N_BEAM*(2+FREQ_W+RATE_W)+MAP_W:0] live_apply_q;

  always @(posedge clk) begin
    logic [N_BEAM-1:0] swap;
    logic [N_BEAM-1:0] nco;
    logic [FREQ_W*N_BEAM-1:0] freq;
    logic [RATE_W*N_BEAM-1:0] rate;
    logic map;
    logic [MAP_W-1:0] map_word;
    logic [ENT_W-1:0] entry;
    logic live;
    int beam;
    if (!rst_n) begin
      dead.delete();
      live_apply_q <= '0;
    end else begin
      // Gather the live entries that leave, in queue order, so the last NCO load and map win
      swap = '0;
      nco = '0;
      freq = '0;
      rate = '0;
      map = 1'b0;
      map_word = '0;
      for (int i = 0; i < DEPTH; i++) begin
        entry = queue_entry_reg[i*ENT_W+:ENT_W];
        beam  = int'(entry[BEAM+:2]);
        live  = queue_valid_reg[i] && !dead.exists(entry);
        if (live && due(entry, ts_now, load_next, cancel_all)) begin
          if (entry[OP]) swap = swap | entry[ARG0+:N_BEAM];
          if (entry[OP+1] && beam < N_BEAM) begin
            nco[beam] = 1'b1;
            freq[beam*FREQ_W+:FREQ_W] = entry[ARG0+:FREQ_W];
            rate[beam*RATE_W+:RATE_W] = entry[ARG1+:RATE_W];
          end
          if (entry[OP+2]) begin
            map = 1'b1;
            map_word = entry[ARG0+:MAP_W];
          end
        end
      end
      live_apply_q <= {swap, nco, freq, rate, map, map_word};

      // Mark what a cancel removes, then revive a value accepted again
      if (cancel_all) begin
        if (ins_valid_reg) dead[ins_entry_reg] = 1'b1;
        for (int i = 0; i < DEPTH; i++) begin
          if (queue_valid_reg[i]) dead[queue_entry_reg[i*ENT_W+:ENT_W]] = 1'b1;
        end
      end
      if (accept && dead.exists(take_entry)) dead.delete(take_entry);
    end
  end

  // Whether the apply outputs carry only what the live entries allow
  function automatic logic live_only(input logic [N_BEAM*(2+FREQ_W+RATE_W)+MAP_W:0] outputs,
                                     input logic [N_BEAM*(2+FREQ_W+RATE_W)+MAP_W:0] allowed);
    logic [N_BEAM-1:0] swap;
    logic [N_BEAM-1:0] nco;
    logic [FREQ_W*N_BEAM-1:0] freq;
    logic [RATE_W*N_BEAM-1:0] rate;
    logic map;
    logic [MAP_W-1:0] map_word;
    logic [N_BEAM-1:0] live_swap;
    logic [N_BEAM-1:0] live_nco;
    logic [FREQ_W*N_BEAM-1:0] live_freq;
    logic [RATE_W*N_BEAM-1:0] live_rate;
    logic live_map;
    logic [MAP_W-1:0] live_map_word;
    logic ok;
    {swap, nco, freq, rate, map, map_word} = outputs;
    {live_swap, live_nco, live_freq, live_rate, live_map, live_map_word} = allowed;
    ok = (swap & ~live_swap) == '0 && (nco & ~live_nco) == '0 && (!map || live_map);
    for (int b = 0; b < N_BEAM; b++) begin
      if (nco[b] && (freq[b*FREQ_W+:FREQ_W] != live_freq[b*FREQ_W+:FREQ_W] ||
                     rate[b*RATE_W+:RATE_W] != live_rate[b*RATE_W+:RATE_W])) begin
        ok = 1'b0;
      end
    end
    if (map && map_word != live_map_word) ok = 1'b0;
    return ok;
  endfunction

  a_applied_live_only :
  assert property (@(posedge clk) disable iff (!rst_n) live_only(apply_out, live_apply_q));

  // Leave the next assertion out of the Verilator benches, because version 5.052 cannot carry
  // a local variable through the repetition
`ifndef VERILATOR
  // Keep the last NCO load and map accepted for each target and timestamp
  // An entry is overridden when another one is the last at its due cycle. The
  // override is not gathered in a local variable of the repetition, because the
  // simulator lost an override gathered in the first cycle after the acceptance.
  logic [ENT_W-1:0] last_entry[logic [TS_W+2:0]];

  function automatic logic [TS_W+2:0] target_key(input logic [ENT_W-1:0] entry);
    return {entry[OP+2] ? 3'(N_BEAM) : {1'b0, entry[BEAM+:2]}, entry[TS_W-1:0]};
  endfunction

  always @(posedge clk) begin
    if (rst_n && accept && (take_entry[OP+1] || take_entry[OP+2])) begin
      last_entry[target_key(take_entry)] <= take_entry;
    end
  end

  function automatic logic overridden(input logic [ENT_W-1:0] entry);
    return last_entry.exists(target_key(entry)) && last_entry[target_key(entry)] != entry;
  endfunction

  function automatic logic waiting(input logic [ENT_W-1:0] entry,
                                   input logic [ENT_W+DEPTH*(ENT_W+1):0] state,
                                   input logic [TS_W-1:0] now, input logic hold,
                                   input logic cancel);
    return held(entry, state) && !cancel &&
        (hold || {1'b0, entry[TS_W-1:0]} > {1'b0, now} + (TS_W + 1)'(APPLY_LEAD + 1));
  endfunction

  // Follow every accepted command until it applies or is cancelled
  // verilog_format: off
  property p_applied_on_time;
    logic [ENT_W-1:0] entry;
    @(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
    (accept, entry = take_entry) |=>
        waiting(entry, store, ts_now, load_next, cancel_all) [* 0:$] ##1
        (cancel_all || (held(entry, store) && due(entry, ts_now, load_next, cancel_all)));
  endproperty

  // Apply every entry that leaves the queue in the next cycle
  property p_leaving_applied(int slot);
    logic [ENT_W-1:0] entry;
    @(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
    (queue_valid_reg[slot] &&
         due(queue_entry_reg[slot*ENT_W+:ENT_W], ts_now, load_next, cancel_all),
     entry = queue_entry_reg[slot*ENT_W+:ENT_W]) |=> applied(entry, overridden(entry), apply_out);
  endproperty
  // verilog_format: on

  a_applied_on_time :
  assert property (p_applied_on_time);

  generate
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_leaving
      a_leaving_applied :
      assert property (p_leaving_applied(slot));
    end
  endgenerate
`endif
`endif

endmodule

// The time base's load bookkeeping, which the load jump rests on
module lsbf_timebase_load_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `LSBF_TS_W-1:0] now_reg,
    input logic                    low_full_reg,
    input logic                    load_pending_reg,
    input logic                    load_done_reg,
    input logic [             4:0] load_count_reg,
    input logic [  `LSBF_TS_W-1:0] load_value_reg,
    input logic [  `LSBF_TS_W-1:0] load_base_reg,
    input logic [             1:0] load_step_reg,
    input logic [  `LSBF_TS_W-1:0] load_target_reg,
    input logic [  `LSBF_TS_W-1:0] load_delta_reg,
    input logic [8*`LSBF_TS_W-1:0] copy_now,
    input logic [             7:0] copy_epoch,
    input logic [             7:0] copy_full,
    input logic                    match_reg,
    input logic [  `LSBF_TS_W-1:0] frame_next_reg,
    input logic [  `LSBF_TS_W-1:0] frame_last_reg
);

  localparam int TS_W = `LSBF_TS_W;
  localparam int HALF_W = TS_W / 2;
  localparam int D_LOAD = `LSBF_D_LOAD;
  localparam int N_COPY = 8;
  localparam int LEADS[N_COPY] = '{
      `LSBF_LEAD_SEQ,
      `LSBF_LEAD_HO,
      `LSBF_LEAD_TRK,
      `LSBF_LEAD_REG,
      `LSBF_LEAD_MAN,
      `LSBF_LEAD_GEO,
      `LSBF_LEAD_ING,
      1
  };

  logic [N_COPY-1:0] copy_ok;
  logic match_ok;

  // The registered boundary compare matches the direct one whenever no load is pending, and the
  // last boundary is the loaded value while one is
  assign match_ok = load_pending_reg ? frame_last_reg == load_value_reg :
      match_reg == (now_reg == frame_next_reg);

  logic [N_COPY-1:0] copy_moved;
  logic [N_COPY-1:0] copy_epoch_base;

  // Tie each copy to the count: early by its lead, on the loaded time base once its jump is past
  always_comb begin
    for (int c = 0; c < N_COPY; c++) begin
      logic [4:0] lead;
      logic [TS_W-1:0] value;
      lead = 5'(LEADS[c]);
      copy_moved[c] = load_pending_reg && !load_done_reg && load_count_reg + lead >= 5'(D_LOAD);
      value = copy_moved[c] ? load_target_reg + TS_W'(load_count_reg + lead - 5'(D_LOAD)) :
          now_reg + TS_W'(lead);
      copy_epoch_base[c] = copy_epoch[c] ^ copy_moved[c];
      copy_ok[c] = copy_now[c*TS_W+:TS_W] == value &&
          copy_full[c] == (value[HALF_W-1:0] == {HALF_W{1'b1}}) &&
          copy_epoch_base[c] == copy_epoch_base[0];
    end
  end

  logic count_ok;
  logic base_ok;
  logic done_ok;
  logic step_ok;
  logic sums_ok;
  logic low_ok;

  // Count the window from the sync, with the old time base advancing beside it
  assign count_ok = !load_pending_reg || (load_count_reg >= 5'd1 && load_count_reg <= 5'(D_LOAD));
  assign base_ok = !load_pending_reg || load_done_reg || now_reg == load_base_reg + TS_W'(load_count_reg);
  assign done_ok = load_done_reg == (load_pending_reg && load_count_reg == 5'(D_LOAD));
  assign step_ok = load_step_reg ==
      {load_pending_reg && load_count_reg == 5'd2, load_pending_reg && load_count_reg == 5'd1};
  assign sums_ok = !load_pending_reg || load_count_reg < 5'd3 ||
      (load_target_reg == load_value_reg + TS_W'(D_LOAD) &&
       load_delta_reg == load_value_reg - load_base_reg);
  assign low_ok = low_full_reg == (now_reg[HALF_W-1:0] == {HALF_W{1'b1}});

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_load_count : assert (count_ok);
      f_load_base : assert (base_ok);
      f_load_done : assert (done_ok);
      f_load_step : assert (step_ok);
      f_load_sums : assert (sums_ok);
      f_low_full : assert (low_ok);
      f_copies : assert (copy_ok == '1);
      f_boundary_match : assert (match_ok);
    end
  end
`else
  a_load_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok);

  a_load_base :
  assert property (@(posedge clk) disable iff (!rst_n) base_ok);

  a_load_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_ok);

  a_load_step :
  assert property (@(posedge clk) disable iff (!rst_n) step_ok);

  a_load_sums :
  assert property (@(posedge clk) disable iff (!rst_n) sums_ok);

  a_low_full :
  assert property (@(posedge clk) disable iff (!rst_n) low_ok);

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n) copy_ok == '1);

  a_boundary_match :
  assert property (@(posedge clk) disable iff (!rst_n) match_ok);
`endif

endmodule

// Each shadow bank is written by one owner at a time: software while it is free and not
// held, the generator while it holds it, and nobody once it is ready, queued or in its guard
module lsbf_shadow_owner_sva #(
    parameter N_BEAM = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             coef_wr_en,
    input logic                             coef_wr_bank,
    input logic [                      1:0] coef_wr_beam,
    input logic                             shift_wr_en,
    input logic                             shift_wr_bank,
    input logic [                      1:0] shift_wr_beam,
    input logic                             sw_ctrl_we,
    input logic [                      3:0] sw_ready,
    input logic                             sw_ctrl_err,
    input logic                             gen_wr_en,
    input logic [                      1:0] gen_wr_beam,
    input logic [               N_BEAM-1:0] gen_ready,
    input logic [               N_BEAM-1:0] gen_busy,
    input logic [               N_BEAM-1:0] gen_hold,
    input logic [               N_BEAM-1:0] master_sel,
    input logic [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state
);

  localparam int SHADOW_W = `LSBF_SHADOW_W;

  logic [N_BEAM-1:0] shadow_free;
  logic [N_BEAM-1:0] sw_coef_ok;
  logic [N_BEAM-1:0] sw_shift_ok;
  logic [N_BEAM-1:0] gen_ok;
  logic [N_BEAM-1:0] held_ready;
  logic [N_BEAM-1:0] held_free_q;
  logic [N_BEAM-1:0] gen_ready_q;
  logic [N_BEAM-1:0] master_q;
  logic [N_BEAM-1:0] free_q;
  logic [N_BEAM-1:0] hold_q;
  logic [2:1] rst_n_past;

  // Judge each beam's writers against its shadow state and the generator's hold
  // A software coefficient reaches the bank a cycle after its judgement, so it is
  // judged against the state and hold of that cycle, and no generator word may
  // land on the same beam in the cycle it is written.
  always_comb begin
    for (int b = 0; b < N_BEAM; b++) begin
      shadow_free[b] = shadow_state[b*SHADOW_W+:SHADOW_W] == `LSBF_SHADOW_FREE;
      sw_coef_ok[b] = !(coef_wr_en && coef_wr_beam == 2'(b)) ||
          (coef_wr_bank != master_q[b] && free_q[b] && !hold_q[b] &&
           !(gen_wr_en && gen_wr_beam == 2'(b)));
      sw_shift_ok[b] = !(shift_wr_en && shift_wr_beam == 2'(b)) ||
          (shift_wr_bank != master_sel[b] && shadow_free[b] && !gen_hold[b]);
      gen_ok[b] = !(gen_wr_en && gen_wr_beam == 2'(b)) || (shadow_free[b] && gen_busy[b]);
      held_ready[b] = sw_ctrl_we && sw_ready[b] && gen_hold[b];
    end
  end

  // Keep the cycle before for the ready marks refused during a hold and the coefficient writes
  always_ff @(posedge clk) begin
    held_free_q <= {N_BEAM{rst_n}} & gen_hold & shadow_free;
    gen_ready_q <= gen_ready;
    master_q    <= master_sel;
    free_q      <= shadow_free;
    hold_q      <= gen_hold;
    rst_n_past  <= {rst_n_past[1], rst_n};
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && rst_n_past[1]) begin
      f_sw_coef_owner : assert (&sw_coef_ok);
    end
    if (rst_n) begin
      f_sw_shift_owner : assert (&sw_shift_ok);
      f_gen_owner : assert (&gen_ok);
      f_gen_ready_free : assert ((gen_ready & ~(shadow_free & gen_busy)) == '0);
      f_gen_one_beam : assert ((gen_busy & (gen_busy - 1'b1)) == '0);
      f_hold_free : assert ((gen_hold & ~shadow_free) == '0);
      f_held_ready_refused : assert (held_ready == '0 || sw_ctrl_err);
      f_held_stays_free : assert ((held_free_q & ~gen_ready_q & ~shadow_free) == '0);
    end
  end
`else
  a_sw_coef_owner :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) &sw_coef_ok);

  a_sw_shift_owner :
  assert property (@(posedge clk) disable iff (!rst_n) &sw_shift_ok);

  a_gen_owner :
  assert property (@(posedge clk) disable iff (!rst_n) &gen_ok);

  a_gen_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_ready & ~(shadow_free & gen_busy)) == '0);

  a_gen_one_beam :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gen_busy));

  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_hold & ~shadow_free) == '0);

  a_held_ready_refused :
  assert property (@(posedge clk) disable iff (!rst_n) held_ready != '0 |-> sw_ctrl_err);

  a_held_stays_free :
  assert property (@(posedge clk) disable iff (!rst_n) (held_free_q & ~gen_ready_q & ~shadow_free) == '0);
`endif

endmodule

// Every valid input tag leaves on exactly the ports that its map enables, two cycles later
module lsbf_beam_out_flow_sva #(
    parameter N_BEAM = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rx_rst,
    input logic                           in_valid,
    input logic [         `LSBF_TS_W-1:0] in_ts,
    input logic [`LSBF_CPLX_W*N_BEAM-1:0] in_data,
    input logic [           8*N_BEAM-1:0] mast_idx,
    input logic [           3*N_BEAM-1:0] map_applied,
    input logic [             N_BEAM-1:0] m_beam_tvalid,
    input logic [`LSBF_CPLX_W*N_BEAM-1:0] m_beam_tdata,
    input logic [  `LSBF_TS_W*N_BEAM-1:0] m_beam_tuser,
    input logic [ `LSBF_TID_W*N_BEAM-1:0] m_beam_tid
);

  localparam int TS_W = `LSBF_TS_W;
  localparam int CPLX_W = `LSBF_CPLX_W;
  localparam int TID_W = `LSBF_TID_W;

  logic [N_BEAM-1:0] want;
  logic [CPLX_W*N_BEAM-1:0] want_data;
  logic [TID_W*N_BEAM-1:0] want_tid;
  logic [N_BEAM-1:0] want_q;
  logic [N_BEAM-1:0] want_qq;
  logic [CPLX_W*N_BEAM-1:0] data_q;
  logic [CPLX_W*N_BEAM-1:0] data_qq;
  logic [TID_W*N_BEAM-1:0] tid_q;
  logic [TID_W*N_BEAM-1:0] tid_qq;
  logic [TS_W-1:0] ts_q;
  logic [TS_W-1:0] ts_qq;
  logic [N_BEAM-1:0] match;

  // Expect each enabled port to carry its mapped beam, tagged with the beam and its mast
  always_comb begin
    for (int p = 0; p < N_BEAM; p++) begin
      logic [1:0] select;
      select = map_applied[3*p+:2];
      want[p] = rst_n && !rx_rst && in_valid && map_applied[3*p+2];
      want_data[p*CPLX_W+:CPLX_W] = 32'(select) < N_BEAM ? in_data[select*CPLX_W+:CPLX_W] : '0;
      want_tid[p*TID_W+:TID_W] = {
        32'(select) < N_BEAM ? mast_idx[select*8+:8] : 8'd0, 6'd0, select
      };
    end
  end

  // Hold the expectation for the two cycles of the output stage
  always_ff @(posedge clk) begin
    want_q  <= want;
    want_qq <= want_q & {N_BEAM{rst_n && !rx_rst}};
    data_q  <= want_data;
    data_qq <= data_q;
    tid_q   <= want_tid;
    tid_qq  <= tid_q;
    ts_q    <= in_ts;
    ts_qq   <= ts_q;
  end

  always_comb begin
    for (int p = 0; p < N_BEAM; p++) begin
      match[p] = !want_qq[p] || (m_beam_tdata[p*CPLX_W+:CPLX_W] == data_qq[p*CPLX_W+:CPLX_W] &&
                                 m_beam_tid[p*TID_W+:TID_W] == tid_qq[p*TID_W+:TID_W] &&
                                 m_beam_tuser[p*TS_W+:TS_W] == ts_qq);
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q   <= 1'b0;
    started_q <= started_q || !rst_n;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      f_one_per_tag : assert (m_beam_tvalid == want_qq);
      f_mapped_beam : assert (&match);
    end
  end
`else
  a_one_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_beam_tvalid == ($past(
      want, 2
  ) & {N_BEAM{$past(
      rst_n && !rx_rst
  )}}));

  a_mapped_beam :
  assert property (@(posedge clk) disable iff (!rst_n) &match);
`endif

endmodule

// A write waits behind at most one read and a read behind at most one write, and each
// response follows the register bus acknowledge at once
module lsbf_axil_progress_sva (
    input logic clk,
    input logic rst_n,
    input logic aw_full_reg,
    input logic w_full_reg,
    input logic wr_issued_reg,
    input logic ar_full_reg,
    input logic rd_issued_reg,
    input logic issue_rd,
    input logic issue_wr,
    input logic req_done,
    input logic req_we_reg,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid
);

  logic wr_waiting;
  logic rd_waiting;
  logic [1:0] reads_ahead_q;
  logic [1:0] writes_ahead_q;
  assign wr_waiting = aw_full_reg && w_full_reg && !wr_issued_reg;
  assign rd_waiting = ar_full_reg && !rd_issued_reg;

  // Count the requests of the other kind issued while one waits
  always_ff @(posedge clk) begin
    if (!rst_n || !wr_waiting || issue_wr) begin
      reads_ahead_q <= '0;
    end else if (issue_rd && reads_ahead_q != 2'd3) begin
      reads_ahead_q <= reads_ahead_q + 1'b1;
    end
    if (!rst_n || !rd_waiting || issue_rd) begin
      writes_ahead_q <= '0;
    end else if (issue_wr && writes_ahead_q != 2'd3) begin
      writes_ahead_q <= writes_ahead_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      f_write_waits_one : assert (reads_ahead_q <= 2'd1);
      f_read_waits_one : assert (writes_ahead_q <= 2'd1);
      f_b_with_ack : assert (!(req_done && req_we_reg) || s_axil_bvalid);
      f_r_with_ack : assert (!(req_done && !req_we_reg) || s_axil_rvalid);
    end
  end
`else
  a_write_waits_one :
  assert property (@(posedge clk) disable iff (!rst_n) reads_ahead_q <= 2'd1);

  a_read_waits_one :
  assert property (@(posedge clk) disable iff (!rst_n) writes_ahead_q <= 2'd1);

  a_b_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) req_done && req_we_reg |-> s_axil_bvalid);

  a_r_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) req_done && !req_we_reg |-> s_axil_rvalid);
`endif

endmodule

// A beam that keeps requesting is granted within N_BEAM cycles
module lsbf_solver_arb_sva #(
    parameter N_BEAM = 4,
    parameter BEAM_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [N_BEAM-1:0] req,
    input logic              grant_any,
    input logic [BEAM_W-1:0] grant_beam,
    input logic [N_BEAM-1:0] grant
);

  logic [N_BEAM-1:0] waiting;
  logic [N_BEAM-1:0][3:0] wait_q;
  logic [N_BEAM-1:0] wait_ok;
  logic grant_ok;

  assign waiting = req & ~grant;
  assign grant_ok = (grant & ~req) == '0 && (grant & (grant - 1'b1)) == '0 &&
      grant_any == (req != '0) && (!grant_any || grant[grant_beam]);

  // Count each beam's cycles of waiting
  always_ff @(posedge clk) begin
    for (int b = 0; b < N_BEAM; b++) begin
      if (!rst_n || !waiting[b]) begin
        wait_q[b] <= '0;
      end else if (wait_q[b] != 4'hF) begin
        wait_q[b] <= wait_q[b] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < N_BEAM; b++) begin
      wait_ok[b] = wait_q[b] < 4'(N_BEAM);
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      f_grant_requester : assert (grant_ok);
      f_wait_bound : assert (&wait_ok);
    end
  end
`else
  a_grant_requester :
  assert property (@(posedge clk) disable iff (!rst_n) grant_ok);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &wait_ok);
`endif

endmodule

// A proof binds only the checkers of its own modules, and simulation binds them all
`ifndef FORMAL
`define LSBF_BIND_SEQUENCER
`define LSBF_BIND_TIMEBASE
`define LSBF_BIND_TOP
`define LSBF_BIND_BEAM_OUT
`define LSBF_BIND_AXIL_SLAVE
`define LSBF_BIND_SOLVER_ARB
`endif

`ifdef LSBF_BIND_SEQUENCER
bind lsbf_sequencer lsbf_seq_apply_sva #(
    .N_BEAM(N_BEAM),
    .ENT_W (ENT_W)
) u_apply_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_rst_start  (ctl_rst_start),
    .ts_now         (ts_now),
    .frame_sync     (frame_sync),
    .load_arm       (load_arm),
    .load_pending   (load_pending),
    .load_done      (load_done),
    .req_ready      (req_ready),
    .req_kind       (req_kind),
    .req_beam       (req_beam),
    .req_imm        (req_imm),
    .req_ts         (req_ts),
    .req_arg0       (req_arg0),
    .req_arg1       (req_arg1),
    .accept         (accept),
    .take_ts        (take_ts),
    .ins_valid_reg  (ins_valid_reg),
    .ins_entry_reg  (ins_entry_reg),
    .queue_valid_reg(queue_valid_reg & ~queue_leave_reg),
    .queue_entry_reg(queue_entry_reg),
    .apply_swap     (apply_swap),
    .apply_nco      (apply_nco),
    .apply_freq     (apply_freq),
    .apply_rate     (apply_rate),
    .apply_map      (apply_map),
    .apply_map_word (apply_map_word),
    .rsp_valid      (rsp_valid),
    .rsp_refused    (rsp_refused),
    .rsp_reason     (rsp_reason)
);
`endif

`ifdef LSBF_BIND_TIMEBASE
bind lsbf_timebase lsbf_timebase_load_sva u_load_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .now_reg         (ts_now_reg),
    .low_full_reg    (low_full_reg),
    .load_pending_reg(load_pending_reg),
    .load_done_reg   (load_done_reg),
    .load_count_reg  (load_count_reg),
    .load_value_reg  (load_value_reg),
    .load_base_reg   (load_base_reg),
    .load_step_reg   (load_step_reg),
    .load_target_reg (load_target_reg),
    .load_delta_reg  (load_delta_reg),
    .copy_now        (copy_now),
    .copy_epoch      (copy_epoch),
    .copy_full       (copy_full),
    .match_reg       (match_reg),
    .frame_next_reg  (frame_next_reg),
    .frame_last_reg  (frame_last_reg)
);
`endif

`ifdef LSBF_BIND_TOP
bind lsbf_top lsbf_shadow_owner_sva #(
    .N_BEAM(N_BEAM)
) u_shadow_owner_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .coef_wr_en   (coef_wr_en),
    .coef_wr_bank (coef_wr_bank),
    .coef_wr_beam (coef_wr_beam),
    .shift_wr_en  (shift_wr_en),
    .shift_wr_bank(shift_wr_bank),
    .shift_wr_beam(shift_wr_beam),
    .sw_ctrl_we   (sw_ctrl_we),
    .sw_ready     (sw_ready),
    .sw_ctrl_err  (sw_ctrl_err),
    .gen_wr_en    (gen_wr_en),
    .gen_wr_beam  (gen_wr_beam),
    .gen_ready    (gen_ready),
    .gen_busy     (gen_busy),
    .gen_hold     (shadow_hold),
    .master_sel   (master_sel),
    .shadow_state (shadow_state)
);
`endif

`ifdef LSBF_BIND_BEAM_OUT
bind lsbf_beam_out lsbf_beam_out_flow_sva #(
    .N_BEAM(N_BEAM)
) u_flow_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_rst       (rx_rst),
    .in_valid     (in_valid),
    .in_ts        (in_ts),
    .in_data      (in_data),
    .mast_idx     (mast_idx),
    .map_applied  (map_applied),
    .m_beam_tvalid(m_beam_tvalid),
    .m_beam_tdata (m_beam_tdata),
    .m_beam_tuser (m_beam_tuser),
    .m_beam_tid   (m_beam_tid)
);
`endif

`ifdef LSBF_BIND_AXIL_SLAVE
bind lsbf_axil_slave lsbf_axil_progress_sva u_progress_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .aw_full_reg  (aw_full_reg),
    .w_full_reg   (w_full_reg),
    .wr_issued_reg(wr_issued_reg),
    .ar_full_reg  (ar_full_reg),
    .rd_issued_reg(rd_issued_reg),
    .issue_rd     (issue_rd),
    .issue_wr     (issue_wr),
    .req_done     (req_done),
    .req_we_reg   (req_we_reg),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid)
);
`endif

`ifdef LSBF_BIND_SOLVER_ARB
bind lsbf_solver_arb lsbf_solver_arb_sva #(
    .N_BEAM(N_BEAM),
    .BEAM_W(BEAM_W)
) u_arb_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .req       (req),
    .grant_any (grant_any),
    .grant_beam(grant_beam),
    .grant     (grant)
);
`endif
