// Time base and frame boundaries

`include "lsbf_defs.vh"

module lsbf_timebase (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         frame_sync,
    input  wire [`LSBF_FRAME_LEN_W-1:0] cfg_frame_len,
    input  wire [       `LSBF_TS_W-1:0] cfg_load_value,
    input  wire                         load_arm,
    output wire [       `LSBF_TS_W-1:0] ts_now,
    output wire                         load_pending,
    output wire                         load_done,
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

  reg  [      TS_W-1:0] now_reg;
  reg  [      TS_W-1:0] now_next;

  reg                   load_pending_reg;
  reg                   load_done_reg;
  reg  [LOAD_CNT_W-1:0] load_count_reg;
  reg  [      TS_W-1:0] load_target_reg;
  reg  [      TS_W-1:0] load_delta_reg;

  reg                   frame_boundary_reg;
  reg  [      TS_W-1:0] frame_last_reg;
  reg  [      TS_W-1:0] frame_next_reg;
  reg  [      TS_W-1:0] frame_last_next;
  reg  [      TS_W-1:0] frame_next_next;

  wire                  sync_taken;
  wire                  load_start;
  wire                  load_jump;
  wire                  frame_periodic;
  wire                  boundary;
  wire [      TS_W-1:0] frame_len_wide;

  // Decode the frame sync and the armed load
  // A sync that arrives while a load is pending is dropped entirely, so it
  // neither loads nor marks a boundary.
  assign sync_taken = frame_sync && !load_pending_reg;
  assign load_start = sync_taken && load_arm;
  assign load_jump  = load_pending_reg && (load_count_reg == LOAD_JUMP_COUNT);

  // Step the timestamp, jumping to the loaded value after D_LOAD cycles
  always @(*) begin
    if (load_jump) begin
      now_next = load_target_reg;
    end else begin
      now_next = now_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TS_W{1'b0}};
    end else begin
      now_reg <= now_next;
    end
  end

  // Run the pending load
  always @(posedge clk) begin
    if (!rst_n) begin
      load_pending_reg <= 1'b0;
      load_done_reg    <= 1'b0;
      load_count_reg   <= {LOAD_CNT_W{1'b0}};
    end else begin
      load_pending_reg <= load_start || (load_pending_reg && !load_done_reg);
      load_done_reg    <= load_jump;
      if (load_start) begin
        load_count_reg <= {{(LOAD_CNT_W - 1) {1'b0}}, 1'b1};
      end else if (load_pending_reg) begin
        load_count_reg <= load_count_reg + 1'b1;
      end else begin
        load_count_reg <= {LOAD_CNT_W{1'b0}};
      end
    end
  end

  // Capture the target and the shift of the old time base at the sync
  always @(posedge clk) begin
    if (!rst_n) begin
      load_target_reg <= {TS_W{1'b0}};
      load_delta_reg  <= {TS_W{1'b0}};
    end else if (load_start) begin
      load_target_reg <= cfg_load_value + D_LOAD;
      load_delta_reg  <= cfg_load_value - now_reg;
    end
  end

  // Find boundaries
  // No boundary is marked while a load is pending. The boundary of an armed
  // sync is TS_LOAD, so from the next cycle the frame registers already hold
  // the new time base.
  assign frame_len_wide = {{(TS_W - LEN_W) {1'b0}}, cfg_frame_len};
  assign frame_periodic = !load_pending_reg && (cfg_frame_len != {LEN_W{1'b0}}) &&
      (now_reg == frame_next_reg);
  assign boundary = sync_taken || frame_periodic;

  // Move the last and next boundary
  always @(*) begin
    frame_last_next = frame_last_reg;
    frame_next_next = frame_next_reg;
    if (load_start) begin
      frame_last_next = cfg_load_value;
      frame_next_next = cfg_load_value + frame_len_wide;
    end else if (boundary) begin
      frame_last_next = now_reg;
      frame_next_next = now_reg + frame_len_wide;
    end else if (load_done_reg) begin
      frame_next_next = frame_last_reg + frame_len_wide;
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

  assign ts_now         = now_reg;
  assign load_pending   = load_pending_reg;
  assign load_done      = load_done_reg;
  assign load_delta     = load_delta_reg;
  assign frame_boundary = frame_boundary_reg;
  assign frame_last     = frame_last_reg;
  assign frame_next     = frame_next_reg;

endmodule
