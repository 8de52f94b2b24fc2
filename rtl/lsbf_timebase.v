// Time base and frame boundaries

`include "lsbf_defs.vh"

module lsbf_timebase (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         frame_sync,
    input  wire [`LSBF_FRAME_LEN_W-1:0] cfg_frame_len,
    input  wire [       `LSBF_TS_W-1:0] cfg_load_value,
    input  wire                         load_arm,
    output wire [       `LSBF_TS_W-1:0] now_seq,
    output wire                         epoch_seq,
    output wire [       `LSBF_TS_W-1:0] now_ho,
    output wire                         epoch_ho,
    output wire [       `LSBF_TS_W-1:0] now_trk,
    output wire                         epoch_trk,
    output wire [       `LSBF_TS_W-1:0] now_reg,
    output wire                         epoch_reg,
    output wire [       `LSBF_TS_W-1:0] now_man,
    output wire                         epoch_man,
    output wire [       `LSBF_TS_W-1:0] now_geo,
    output wire                         epoch_geo,
    output wire [       `LSBF_TS_W-1:0] now_ing,
    output wire                         load_pending,
    output wire                         load_done,
    output wire                         load_soon,
    output wire [       `LSBF_TS_W-1:0] load_delta,
    output wire                         frame_boundary,
    output wire [       `LSBF_TS_W-1:0] frame_last,
    output wire [       `LSBF_TS_W-1:0] frame_next
);

  localparam TS_W = `LSBF_TS_W;
  localparam LEN_W = `LSBF_FRAME_LEN_W;
  localparam D_LOAD = `LSBF_D_LOAD;
  localparam LOAD_CNT_W = 5;

  localparam [LOAD_CNT_W-1:0] LOAD_JUMP_COUNT = D_LOAD - 1;
  localparam [LOAD_CNT_W-1:0] LOAD_SOON_COUNT = D_LOAD - 2;
  localparam [LEN_W-1:0] LEN_ONE = 1;
  localparam [LEN_W-1:0] LEN_AFTER_LOAD = D_LOAD + 1;
  localparam HALF_W = TS_W / 2;
  localparam QUARTER_W = HALF_W / 2;
  localparam [HALF_W-1:0] HALF_ONES = {HALF_W{1'b1}};
  localparam [HALF_W-1:0] HALF_LAST = {{(HALF_W - 1) {1'b1}}, 1'b0};

  localparam N_COPY = 8;
  localparam COPY_SEQ = 0;
  localparam COPY_HO = 1;
  localparam COPY_TRK = 2;
  localparam COPY_REG = 3;
  localparam COPY_MAN = 4;
  localparam COPY_GEO = 5;
  localparam COPY_ING = 6;
  localparam COPY_AHEAD = 7;

  reg  [       TS_W-1:0] ts_now_reg;
  reg  [       TS_W-1:0] now_next;
  reg                    low_full_reg;
  reg                    low_full_next;

  reg                    load_pending_reg;
  reg                    load_done_reg;
  reg                    load_soon_reg;
  reg  [ LOAD_CNT_W-1:0] load_count_reg;
  reg  [       TS_W-1:0] load_value_reg;
  reg  [       TS_W-1:0] load_base_reg;
  reg  [            1:0] load_step_reg;
  reg  [       TS_W-1:0] load_target_reg;
  reg  [       TS_W-1:0] load_delta_reg;
  reg                    target_carry_reg;
  reg                    delta_borrow_reg;

  reg                    frame_boundary_reg;
  reg  [       TS_W-1:0] frame_last_reg;
  reg  [       TS_W-1:0] frame_next_reg;
  reg  [       TS_W-1:0] frame_last_next;
  reg  [       TS_W-1:0] frame_next_next;

  wire [       TS_W-1:0] ts_now;
  wire [       TS_W-1:0] now_ahead;
  reg                    match_reg;
  reg                    match_next;
  wire [N_COPY*TS_W-1:0] copy_now;
  wire [     N_COPY-1:0] copy_epoch;
  // Read only by the proof of the copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     N_COPY-1:0] copy_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   sync_taken;
  wire                   load_start;
  wire                   load_jump;
  wire                   frame_periodic;
  wire                   boundary;
  (* keep *)wire [     HALF_W-1:0] now_high_up;
  wire [       TS_W-1:0] next_after_now;
  wire [       TS_W-1:0] next_after_load;
  wire [       TS_W-1:0] next_after_last;
  wire [       HALF_W:0] target_low;
  wire [       HALF_W:0] delta_low;

  // Decode the frame sync and the armed load
  // A sync that arrives while a load is pending is dropped entirely, so it
  // neither loads nor marks a boundary.
  assign sync_taken  = frame_sync && !load_pending_reg;
  assign load_start  = sync_taken && load_arm;
  assign load_jump   = load_pending_reg && (load_count_reg == LOAD_JUMP_COUNT);

  // Step the timestamp, jumping to the loaded value after D_LOAD cycles
  // The count runs in two halves. The carry into the upper half is decided a
  // cycle ahead, so no carry runs across all 64 bits in one cycle.
  assign now_high_up = ts_now[TS_W-1:HALF_W] + 1'b1;

  always @(*) begin
    if (load_jump) begin
      now_next      = load_target_reg;
      low_full_next = load_target_reg[HALF_W-1:0] == HALF_ONES;
    end else begin
      now_next[HALF_W-1:0] = ts_now[HALF_W-1:0] + 1'b1;
      now_next[TS_W-1:HALF_W] = low_full_reg ? now_high_up : ts_now[TS_W-1:HALF_W];
      low_full_next = ts_now[HALF_W-1:0] == HALF_LAST;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_now_reg   <= {TS_W{1'b0}};
      low_full_reg <= 1'b0;
    end else begin
      ts_now_reg   <= now_next;
      low_full_reg <= low_full_next;
    end
  end

  // Run the pending load
  always @(posedge clk) begin
    if (!rst_n) begin
      load_pending_reg <= 1'b0;
      load_done_reg    <= 1'b0;
      load_soon_reg    <= 1'b0;
      load_count_reg   <= {LOAD_CNT_W{1'b0}};
    end else begin
      load_pending_reg <= load_start || (load_pending_reg && !load_done_reg);
      load_done_reg    <= load_jump;
      load_soon_reg    <= load_pending_reg && (load_count_reg == LOAD_SOON_COUNT);
      if (load_start) begin
        load_count_reg <= {{(LOAD_CNT_W - 1) {1'b0}}, 1'b1};
      end else if (load_pending_reg) begin
        load_count_reg <= load_count_reg + 1'b1;
      end else begin
        load_count_reg <= {LOAD_CNT_W{1'b0}};
      end
    end
  end

  // Capture the loaded value and the old time at the sync
  always @(posedge clk) begin
    if (load_start) begin
      load_value_reg <= cfg_load_value;
      load_base_reg  <= ts_now;
    end
  end

  // Form the target and the shift of the old time base in halves
  // The lower halves follow in the cycle after the sync and the upper halves
  // one cycle later, long before the jump and before the tracker reads the
  // shift at the end of the load.
  assign target_low = {1'b0, load_value_reg[HALF_W-1:0]} + D_LOAD;
  assign delta_low  = {1'b0, load_value_reg[HALF_W-1:0]} - {1'b0, load_base_reg[HALF_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_step_reg <= 2'b00;
    end else begin
      load_step_reg <= {load_step_reg[0], load_start};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_target_reg  <= {TS_W{1'b0}};
      load_delta_reg   <= {TS_W{1'b0}};
      target_carry_reg <= 1'b0;
      delta_borrow_reg <= 1'b0;
    end else if (load_step_reg[0]) begin
      load_target_reg[HALF_W-1:0] <= target_low[HALF_W-1:0];
      load_delta_reg[HALF_W-1:0] <= delta_low[HALF_W-1:0];
      target_carry_reg <= target_low[HALF_W];
      delta_borrow_reg <= delta_low[HALF_W];
    end else if (load_step_reg[1]) begin
      load_target_reg[TS_W-1:HALF_W] <= load_value_reg[TS_W-1:HALF_W] +
          {{(HALF_W - 1) {1'b0}}, target_carry_reg};
      load_delta_reg[TS_W-1:HALF_W] <= load_value_reg[TS_W-1:HALF_W] -
          load_base_reg[TS_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, delta_borrow_reg};
    end
  end

  // Find boundaries
  // No boundary is marked while a load is pending. The boundary of an armed
  // sync is TS_LOAD, so from the next cycle the frame registers already hold
  // the new time base.
  assign frame_periodic = !load_pending_reg && (cfg_frame_len != {LEN_W{1'b0}}) && match_reg;

  // Compare next cycle's time with its next boundary a cycle early
  // A load, a boundary or the end of a load moves the next boundary in this
  // cycle. The new one then meets next cycle's time only for a frame of one
  // cycle after a boundary, or of D_LOAD + 1 cycles after a load.
  assign now_ahead = copy_now[COPY_AHEAD*TS_W+:TS_W];

  always @(*) begin
    if (load_start) begin
      match_next = 1'b0;
    end else if (boundary) begin
      match_next = cfg_frame_len == LEN_ONE;
    end else if (load_done_reg) begin
      match_next = cfg_frame_len == LEN_AFTER_LOAD;
    end else begin
      match_next = now_ahead == frame_next_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= 1'b1;
    end else begin
      match_reg <= match_next;
    end
  end
  assign boundary = sync_taken || frame_periodic;

  // Add the frame length to each base
  // Each quarter of the lower half is summed for both carries in and picked
  // by the carry of the quarter below, and the upper half is incremented
  // beside it. The sums are kept as nets, so synthesis can neither chain a
  // quarter behind the carry below nor share one adder behind the boundary
  // decode.
  localparam N_BASE = 3;
  localparam BASE_NOW = 0;
  localparam BASE_LOAD = 1;
  localparam BASE_LAST = 2;

  wire [N_BASE*TS_W-1:0] base_value;
  wire [N_BASE*TS_W-1:0] base_next;

  assign base_value[BASE_NOW*TS_W+:TS_W]  = ts_now;
  assign base_value[BASE_LOAD*TS_W+:TS_W] = cfg_load_value;
  assign base_value[BASE_LAST*TS_W+:TS_W] = frame_last_reg;

  genvar n;
  generate
    for (n = 0; n < N_BASE; n = n + 1) begin : g_base
      wire [     TS_W-1:0] base = base_value[n*TS_W+:TS_W];
      (* keep *)wire [QUARTER_W:0] low_sum;
      (* keep *)wire [QUARTER_W:0] mid_sum;
      (* keep *)wire [QUARTER_W:0] mid_sum_up;
      (* keep *)wire [HALF_W-1:0] high_up;
      wire              low_carry;

      assign low_sum = {1'b0, base[QUARTER_W-1:0]} + {1'b0, cfg_frame_len[QUARTER_W-1:0]};
      assign mid_sum = {1'b0, base[QUARTER_W+:QUARTER_W]} +
          {1'b0, cfg_frame_len[QUARTER_W+:QUARTER_W]};
      assign mid_sum_up = {1'b0, base[QUARTER_W+:QUARTER_W]} +
          {1'b0, cfg_frame_len[QUARTER_W+:QUARTER_W]} + 1'b1;
      assign high_up = base[TS_W-1:HALF_W] + 1'b1;
      assign low_carry = low_sum[QUARTER_W] ? mid_sum_up[QUARTER_W] : mid_sum[QUARTER_W];

      assign base_next[n*TS_W+:TS_W] = {
        low_carry ? high_up : base[TS_W-1:HALF_W],
        low_sum[QUARTER_W] ? mid_sum_up[QUARTER_W-1:0] : mid_sum[QUARTER_W-1:0],
        low_sum[QUARTER_W-1:0]
      };
    end
  endgenerate

  assign next_after_now  = base_next[BASE_NOW*TS_W+:TS_W];
  assign next_after_load = base_next[BASE_LOAD*TS_W+:TS_W];
  assign next_after_last = base_next[BASE_LAST*TS_W+:TS_W];

  // Move the last and next boundary
  always @(*) begin
    frame_last_next = frame_last_reg;
    frame_next_next = frame_next_reg;
    if (load_start) begin
      frame_last_next = cfg_load_value;
      frame_next_next = next_after_load;
    end else if (boundary) begin
      frame_last_next = ts_now;
      frame_next_next = next_after_now;
    end else if (load_done_reg) begin
      frame_next_next = next_after_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_boundary_reg <= 1'b0;
      frame_last_reg     <= {TS_W{1'b0}};
      frame_next_reg     <= {TS_W{1'b0}};
    end else begin
      frame_boundary_reg <= boundary;
      frame_last_reg     <= frame_last_next;
      frame_next_reg     <= frame_next_next;
    end
  end

  // Look up the lead of each copy
  function [LOAD_CNT_W-1:0] copy_lead;
    input integer copy;
    begin
      case (copy)
        COPY_SEQ: copy_lead = `LSBF_LEAD_SEQ;
        COPY_HO:  copy_lead = `LSBF_LEAD_HO;
        COPY_TRK: copy_lead = `LSBF_LEAD_TRK;
        COPY_REG: copy_lead = `LSBF_LEAD_REG;
        COPY_MAN: copy_lead = `LSBF_LEAD_MAN;
        COPY_GEO: copy_lead = `LSBF_LEAD_GEO;
        COPY_ING: copy_lead = `LSBF_LEAD_ING;
        default:  copy_lead = 1;
      endcase
    end
  endfunction


  // Send each consumer its own copy of now, early by its lead
  // A copy jumps to the loaded value as many cycles before the load cycle
  // as its lead, and its epoch toggles with the jump. The target is complete
  // from the third cycle of a load, which bounds the lead.

  genvar c;
  generate
    for (c = 0; c < N_COPY; c = c + 1) begin : g_copy
      localparam [LOAD_CNT_W-1:0] LEAD = copy_lead(c);
      localparam [LOAD_CNT_W-1:0] JUMP_COUNT = LOAD_JUMP_COUNT - LEAD;
      localparam [TS_W-1:0] RESET_NOW = {{(TS_W - LOAD_CNT_W) {1'b0}}, LEAD};

      reg  [  TS_W-1:0] copy_reg;
      reg  [  TS_W-1:0] copy_next;
      reg               copy_full_reg;
      reg               copy_full_next;
      reg               copy_epoch_reg;
      wire              jump;
      wire [HALF_W-1:0] copy_high_up;

      assign jump = load_pending_reg && (load_count_reg == JUMP_COUNT);
      assign copy_high_up = copy_reg[TS_W-1:HALF_W] + 1'b1;

      always @(*) begin
        if (jump) begin
          copy_next      = load_target_reg;
          copy_full_next = load_target_reg[HALF_W-1:0] == HALF_ONES;
        end else begin
          copy_next[HALF_W-1:0] = copy_reg[HALF_W-1:0] + 1'b1;
          copy_next[TS_W-1:HALF_W] = copy_full_reg ? copy_high_up : copy_reg[TS_W-1:HALF_W];
          copy_full_next = copy_reg[HALF_W-1:0] == HALF_LAST;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          copy_reg       <= RESET_NOW;
          copy_full_reg  <= 1'b0;
          copy_epoch_reg <= 1'b0;
        end else begin
          copy_reg       <= copy_next;
          copy_full_reg  <= copy_full_next;
          copy_epoch_reg <= copy_epoch_reg ^ jump;
        end
      end

      assign copy_now[c*TS_W+:TS_W] = copy_reg;
      assign copy_epoch[c] = copy_epoch_reg;
      assign copy_full[c] = copy_full_reg;
    end
  endgenerate

  assign now_seq        = copy_now[COPY_SEQ*TS_W+:TS_W];
  assign epoch_seq      = copy_epoch[COPY_SEQ];
  assign now_ho         = copy_now[COPY_HO*TS_W+:TS_W];
  assign epoch_ho       = copy_epoch[COPY_HO];
  assign now_trk        = copy_now[COPY_TRK*TS_W+:TS_W];
  assign epoch_trk      = copy_epoch[COPY_TRK];
  assign now_reg        = copy_now[COPY_REG*TS_W+:TS_W];
  assign epoch_reg      = copy_epoch[COPY_REG];
  assign now_man        = copy_now[COPY_MAN*TS_W+:TS_W];
  assign epoch_man      = copy_epoch[COPY_MAN];
  assign now_geo        = copy_now[COPY_GEO*TS_W+:TS_W];
  assign epoch_geo      = copy_epoch[COPY_GEO];
  assign now_ing        = copy_now[COPY_ING*TS_W+:TS_W];

  assign ts_now         = ts_now_reg;
  assign load_pending   = load_pending_reg;
  assign load_done      = load_done_reg;
  assign load_soon      = load_soon_reg;
  assign load_delta     = load_delta_reg;
  assign frame_boundary = frame_boundary_reg;
  assign frame_last     = frame_last_reg;
  assign frame_next     = frame_next_reg;

endmodule
