// Folded Givens QR of the snapshots

`include "lsbf_defs.vh"

module lsbf_solver_qr #(
    parameter N_ELEM  = 16,
    parameter N_BEAM  = 4,
    parameter MANT_W  = 24,
    parameter ITER    = 24,
    parameter GUARD   = 4,
    parameter ENGINES = 8,
    parameter BLK     = 17,
    parameter PERIOD  = 68
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire                     start_valid,
    input wire        [       1:0] start_beam,
    input wire signed [       6:0] start_shift,
    input wire        [MANT_W-1:0] start_diag,

    output wire                           snap_rd_en,
    output wire [                    1:0] snap_rd_beam,
    output wire [   `LSBF_SNAP_IDX_W-1:0] snap_rd_row,
    input  wire [N_ELEM*`LSBF_CPLX_W-1:0] snap_rd_data,

    output wire [N_BEAM-1:0] done_mask,

    output wire                                  rd_busy,
    input  wire [                   ENGINES-1:0] sv_rd_en,
    input  wire [ENGINES*$clog2(N_BEAM*BLK)-1:0] sv_rd_addr,
    output wire [          ENGINES*2*MANT_W-1:0] sv_rd_data
);

  localparam N = N_ELEM;
  localparam CELLS = N * (N + 1) / 2;
  localparam DEPTH = N_BEAM * BLK;
  localparam ADDR_W = $clog2(DEPTH);
  localparam XADDR_W = $clog2(2 * DEPTH);
  localparam SLOT_W = BLK > 1 ? $clog2(BLK) : 1;
  localparam SLOTS = 1 << SLOT_W;
  localparam ROW_W = $clog2(N);
  localparam COL_W = $clog2(N);
  localparam BEAM_W = N_BEAM > 1 ? $clog2(N_BEAM) : 1;
  localparam TAG_W = BEAM_W + SLOT_W + 1;
  localparam CYC_W = $clog2(PERIOD + 1);
  localparam STEP_W = 8;
  localparam LAST_STEP_INT = 63 + 2 * (N - 1);
  localparam [7:0] LAST_STEP = LAST_STEP_INT[7:0];
  localparam ROW0_SLOTS = (N + ENGINES - 1) / ENGINES;
  localparam CPLX_W = 2 * MANT_W;
  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam ENGINE_W = ENGINES > 1 ? $clog2(ENGINES) : 1;
  localparam SNAP_DEPTH = 2 * N_BEAM;
  localparam SNAP_ADDR_W = $clog2(SNAP_DEPTH);
  localparam SNAP_WORD_W = ROW0_SLOTS * CPLX_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_READY = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  // Triangle geometry, cells counted row by row
  function integer row_start;
    input integer row;
    begin
      row_start = row * N - row * (row - 1) / 2;
    end
  endfunction

  function integer row_of;
    input integer cell_index;
    integer i;
    begin
      row_of = 0;
      for (i = 1; i < N; i = i + 1) if (row_start(i) <= cell_index) row_of = i;
    end
  endfunction

  function integer col_of;
    input integer cell_index;
    begin
      col_of = row_of(cell_index) + cell_index - row_start(row_of(cell_index));
    end
  endfunction

  // Cell that takes the row passed on by an off-diagonal cell_index
  function integer next_cell;
    input integer cell_index;
    begin
      next_cell = row_start(row_of(cell_index) + 1) + col_of(cell_index) - row_of(cell_index) - 1;
    end
  endfunction

  // Bank addresses of a beam's cells and of its passed-on rows
  localparam [9:0] SNAP_LIMIT = 10'd64;

  localparam [ADDR_W-1:0] BLK_A = BLK[ADDR_W-1:0];
  localparam [XADDR_W-1:0] BLK_X = BLK[XADDR_W-1:0];
  localparam [XADDR_W-1:0] HALF_X = DEPTH[XADDR_W-1:0];

  function [ADDR_W-1:0] beam_base;
    input [BEAM_W-1:0] beam;
    integer k;
    begin
      beam_base = {ADDR_W{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) if (k[BEAM_W-1:0] < beam) beam_base = beam_base + BLK_A;
    end
  endfunction

  function [XADDR_W-1:0] x_base;
    input parity;
    input [BEAM_W-1:0] beam;
    integer k;
    begin
      x_base = parity ? HALF_X : {XADDR_W{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) if (k[BEAM_W-1:0] < beam) x_base = x_base + BLK_X;
    end
  endfunction

  // Step counter and block decode
  reg [CYC_W-1:0] cycle_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [BEAM_W-1:0] block_beam_reg;
  reg block_active_reg;
  localparam LAST_CYCLE_INT = PERIOD - 1;
  localparam LAST_SLOT_INT = BLK - 1;
  localparam LAST_BEAM_INT = N_BEAM - 1;
  localparam [CYC_W-1:0] LAST_CYCLE = LAST_CYCLE_INT[CYC_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INT[SLOT_W-1:0];
  localparam [BEAM_W-1:0] LAST_BEAM = LAST_BEAM_INT[BEAM_W-1:0];
  wire step_end = cycle_reg == LAST_CYCLE;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg        <= {CYC_W{1'b0}};
      slot_reg         <= {SLOT_W{1'b0}};
      block_beam_reg   <= {BEAM_W{1'b0}};
      block_active_reg <= 1'b1;
    end else if (step_end) begin
      cycle_reg        <= {CYC_W{1'b0}};
      slot_reg         <= {SLOT_W{1'b0}};
      block_beam_reg   <= {BEAM_W{1'b0}};
      block_active_reg <= 1'b1;
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      if (slot_reg == LAST_SLOT) begin
        slot_reg       <= {SLOT_W{1'b0}};
        block_beam_reg <= block_beam_reg + 1'b1;
        if (block_beam_reg == LAST_BEAM) block_active_reg <= 1'b0;
      end else begin
        slot_reg <= slot_reg + 1'b1;
      end
    end
  end

  // Beam states
  reg [1:0] state_reg[0:N_BEAM-1];
  reg [STEP_W-1:0] step_reg[0:N_BEAM-1];
  reg signed [6:0] shift_reg[0:N_BEAM-1];
  reg [MANT_W-1:0] diag_reg[0:N_BEAM-1];

  wire [N_BEAM-1:0] prefetch_now;
  reg snap_pending_reg;
  reg snap_arrive_reg;
  reg [BEAM_W-1:0] snap_beam_pending;
  reg [BEAM_W-1:0] snap_beam_arrive;
  reg snap_par_pending;
  reg snap_par_arrive;
  reg snap_take_reg;
  reg [BEAM_W-1:0] snap_beam_take;
  reg snap_par_take;

  genvar b;
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_prefetch
      localparam PREFETCH_INT = b * BLK + ROW0_SLOTS;
      localparam [CYC_W-1:0] PREFETCH_CYCLE = PREFETCH_INT[CYC_W-1:0];
      assign prefetch_now[b] = cycle_reg == PREFETCH_CYCLE &&
          (state_reg[b] == ST_LOAD || (state_reg[b] == ST_RUN && step_reg[b] < 8'd63));
    end
  endgenerate

  // Load, join at a step boundary, run the wavefront
  integer beam_index;
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1) begin
        state_reg[beam_index] <= ST_IDLE;
        step_reg[beam_index]  <= {STEP_W{1'b0}};
      end
    end else begin
      for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1) begin
        case (state_reg[beam_index])
          ST_IDLE:
          if (start_valid && start_beam == beam_index[1:0]) state_reg[beam_index] <= ST_LOAD;
          ST_LOAD: if (prefetch_now[beam_index]) state_reg[beam_index] <= ST_READY;
          ST_READY:
          if (step_end) begin
            state_reg[beam_index] <= ST_RUN;
            step_reg[beam_index]  <= {STEP_W{1'b0}};
          end
          default:
          if (step_end) begin
            if (step_reg[beam_index] == LAST_STEP) state_reg[beam_index] <= ST_IDLE;
            step_reg[beam_index] <= step_reg[beam_index] + 1'b1;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1) begin
      if (start_valid && start_beam == beam_index[1:0] && state_reg[beam_index] == ST_IDLE) begin
        shift_reg[beam_index] <= start_shift;
        diag_reg[beam_index]  <= start_diag;
      end
    end
  end

  // Report the end of each beam's last step
  reg [N_BEAM-1:0] done_reg;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      done_reg <= {N_BEAM{1'b0}};
    end else begin
      for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1) begin
        done_reg[beam_index] <= step_end && state_reg[beam_index] == ST_RUN &&
            step_reg[beam_index] == LAST_STEP;
      end
    end
  end

  assign done_mask = done_reg;

  // Fetch the next snapshot row of each running beam
  reg [BEAM_W-1:0] prefetch_beam;
  reg [1:0] prefetch_port_beam;
  reg [5:0] prefetch_row;
  always @(*) begin
    prefetch_beam = {BEAM_W{1'b0}};
    prefetch_port_beam = 2'd0;
    prefetch_row = 6'd0;
    for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1) begin
      if (prefetch_now[beam_index]) begin
        prefetch_beam = beam_index[BEAM_W-1:0];
        prefetch_port_beam = beam_index[1:0];
        prefetch_row = state_reg[beam_index] == ST_LOAD ? 6'd0 : step_reg[beam_index][5:0] + 1'b1;
      end
    end
  end

  assign snap_rd_en   = |prefetch_now;
  assign snap_rd_beam = prefetch_port_beam;
  assign snap_rd_row  = prefetch_row;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      snap_pending_reg <= 1'b0;
      snap_arrive_reg  <= 1'b0;
      snap_take_reg    <= 1'b0;
    end else begin
      snap_pending_reg <= snap_rd_en;
      snap_arrive_reg  <= snap_pending_reg;
      snap_take_reg    <= snap_arrive_reg;
    end
  end

  always @(posedge clk) begin
    snap_beam_pending <= prefetch_beam;
    snap_par_pending  <= prefetch_row[0];
    snap_beam_arrive  <= snap_beam_pending;
    snap_par_arrive   <= snap_par_pending;
    snap_beam_take    <= snap_beam_arrive;
    snap_par_take     <= snap_par_arrive;
  end

  // Scale and conjugate the arriving row, a cycle after it is taken from
  // the port, so that the conjugate and the rounding fall in different cycles
  wire signed [6:0] arrive_shift = shift_reg[snap_beam_take];
  wire [CPLX_W-1:0] arrive_x[0:N-1];

  // Only the low bits are kept: the shift bounds the scaled row by 2^22, so the
  // upper bits repeat the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  function [MANT_W-1:0] scale_sample;
    input [SAMPLE_W:0] value;
    input signed [6:0] shift;
    reg signed [MANT_W+SAMPLE_W:0] wide;
    reg signed [MANT_W+SAMPLE_W:0] rounded;
    begin
      wide = {{MANT_W{value[SAMPLE_W]}}, value};
      if (shift >= 0) begin
        rounded = wide <<< shift;
      end else begin
        rounded = (wide + ({{(MANT_W + SAMPLE_W) {1'b0}}, 1'b1} <<< (-shift - 1))) >>> (-shift);
      end
      scale_sample = rounded[MANT_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_arrive
      reg [SAMPLE_W:0] take_re_reg;
      reg [SAMPLE_W:0] take_im_reg;

      always @(posedge clk) begin
        if (snap_arrive_reg) begin
          take_re_reg <= {snap_rd_data[c*32+15], snap_rd_data[c*32+:16]};
          take_im_reg <= -{snap_rd_data[c*32+31], snap_rd_data[c*32+16+:16]};
        end
      end

      assign arrive_x[c] = {
        scale_sample(take_im_reg, arrive_shift), scale_sample(take_re_reg, arrive_shift)
      };
    end
  endgenerate

  // Entry of the current row-0 slot in each engine's snapshot word, unused
  // where row 0 fits in one slot
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SLOT_W-1:0] snap_slot_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    snap_slot_reg <= slot_reg;
  end

  // Rotation directions of each beam, row and step parity
  wire [ITER:0] dirs_phase[0:N_BEAM-1][0:N-1][0:1];
  wire [ITER-1:0] dirs_givens[0:N_BEAM-1][0:N-1][0:1];

  // Current block
  wire [BEAM_W-1:0] blk_beam = block_beam_reg;
  wire [STEP_W-1:0] blk_step = step_reg[blk_beam];
  wire blk_run = block_active_reg && state_reg[blk_beam] == ST_RUN;
  wire blk_par = blk_step[0];

  wire [ENGINES-1:0] ph_valid;
  wire [ENGINES-1:0] qr_rd;
  wire [ENGINES-1:0] ph_boundary;
  wire [TAG_W-1:0] ph_tag[0:ENGINES-1];
  wire [ITER:0] ph_dirs[0:ENGINES-1];
  wire [TAG_W-1:0] gn_tag[0:ENGINES-1];
  wire [ENGINES-1:0] res_valid;
  wire [ENGINES-1:0] res_boundary;
  wire [TAG_W-1:0] res_tag[0:ENGINES-1];
  wire [CPLX_W-1:0] res_x[0:ENGINES-1];
  wire [ITER-1:0] res_dirs[0:ENGINES-1];
  wire [ENGINE_W-1:0] x_bank[0:ENGINES-1];
  wire [XADDR_W-1:0] x_addr[0:ENGINES-1];
  wire [ENGINES-1:0] x_send;

  reg [ENGINES-1:0] xw_en_reg;
  reg [XADDR_W-1:0] xw_addr_reg[0:ENGINES-1];
  reg [CPLX_W-1:0] xw_data_reg[0:ENGINES-1];

  genvar e;
  genvar a;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      // Tables span every slot number, and slots past the block hold no cell
      wire [ROW_W-1:0] rom_row[0:SLOTS-1];
      wire [COL_W-1:0] rom_col[0:SLOTS-1];
      wire [SLOTS-1:0] rom_cell;
      wire [ENGINE_W-1:0] rom_next_bank[0:SLOTS-1];
      wire [SLOT_W-1:0] rom_next_slot[0:SLOTS-1];

      for (a = 0; a < SLOTS; a = a + 1) begin : g_slot
        localparam CELL = a * ENGINES + e;
        localparam VALID = a < BLK && CELL < CELLS;
        localparam ROW = VALID ? row_of(CELL) : 0;
        localparam COL = VALID ? col_of(CELL) : 0;
        localparam NEXT = VALID && COL != ROW ? next_cell(CELL) : 0;
        localparam NEXT_BANK_INT = NEXT % ENGINES;
        localparam NEXT_SLOT_INT = NEXT / ENGINES;
        localparam [ENGINE_W-1:0] NEXT_BANK = NEXT_BANK_INT[ENGINE_W-1:0];
        localparam [SLOT_W-1:0] NEXT_SLOT = NEXT_SLOT_INT[SLOT_W-1:0];
        assign rom_row[a]       = ROW[ROW_W-1:0];
        assign rom_col[a]       = COL[COL_W-1:0];
        assign rom_cell[a]      = VALID;
        assign rom_next_bank[a] = NEXT_BANK;
        assign rom_next_slot[a] = NEXT_SLOT;
      end

      // Decode this engine's cell_index of the block
      wire [ROW_W-1:0] row = rom_row[slot_reg];
      wire [COL_W-1:0] col = rom_col[slot_reg];
      wire boundary = row == col;
      wire signed [STEP_W+1:0] snap_index = $signed(
          {2'b00, blk_step}
      ) - $signed(
          {{(STEP_W - ROW_W + 1) {1'b0}}, row, 1'b0}
      ) - $signed(
          {{(STEP_W + 1) {1'b0}}, ~boundary}
      );
      wire op_valid = blk_run && rom_cell[slot_reg] && !snap_index[STEP_W+1] &&
          snap_index < $signed(
          SNAP_LIMIT
      );
      wire op_init = snap_index == {(STEP_W + 2) {1'b0}};
      wire op_x_snap = row == {ROW_W{1'b0}};
      wire x_par = boundary ? ~blk_par : blk_par;
      wire [ADDR_W-1:0] raddr = beam_base(blk_beam) + {{(ADDR_W - SLOT_W) {1'b0}}, slot_reg};
      wire [XADDR_W-1:0] xaddr = x_base(x_par, blk_beam) + {{(XADDR_W - SLOT_W) {1'b0}}, slot_reg};
      // With one beam the beam bit of the word address is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BEAM_W:0] snap_rd_word = {blk_beam, snap_index[0]};
      wire [BEAM_W:0] snap_wr_word = {snap_beam_take, snap_par_take};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SNAP_WORD_W-1:0] snap_wr_data;
      wire [SNAP_WORD_W-1:0] snap_rd_data_word;
      wire [CPLX_W-1:0] snap_x;

      // Keep the row-0 entries this engine takes, one per row-0 slot, for
      // both step parities of every beam
      for (a = 0; a < ROW0_SLOTS; a = a + 1) begin : g_snap_slot
        localparam COLUMN = a * ENGINES + e;
        if (COLUMN < N) begin : g_used
          assign snap_wr_data[a*CPLX_W+:CPLX_W] = arrive_x[COLUMN];
        end else begin : g_unused
          assign snap_wr_data[a*CPLX_W+:CPLX_W] = {CPLX_W{1'b0}};
        end
      end

      lsbf_ram_1r1w #(
          .DEPTH(SNAP_DEPTH),
          .WIDTH(SNAP_WORD_W)
      ) u_snap_bank (
          .clk    (clk),
          .wr_en  (snap_take_reg && rst_n),
          .wr_addr(snap_wr_word[SNAP_ADDR_W-1:0]),
          .wr_data(snap_wr_data),
          .rd_en  (op_valid && op_x_snap && rst_n),
          .rd_addr(snap_rd_word[SNAP_ADDR_W-1:0]),
          .rd_data(snap_rd_data_word)
      );

      // Pick the slot's entry, entry 0 outside the row-0 slots
      if (ROW0_SLOTS > 1) begin : g_pick
        reg [CPLX_W-1:0] snap_pick;
        integer slot;

        always @(*) begin
          snap_pick = snap_rd_data_word[CPLX_W-1:0];
          for (slot = 1; slot < ROW0_SLOTS; slot = slot + 1) begin
            if (snap_slot_reg == slot[SLOT_W-1:0])
              snap_pick = snap_rd_data_word[slot*CPLX_W+:CPLX_W];
          end
        end

        assign snap_x = snap_pick;
      end else begin : g_one
        assign snap_x = snap_rd_data_word;
      end

      wire [ITER:0] phase_dirs = dirs_phase[blk_beam][row][~blk_par];

      // Look up the row's directions a cycle before the rotation takes them
      wire [BEAM_W-1:0] gn_beam = gn_tag[e][TAG_W-1:TAG_W-BEAM_W];
      wire [SLOT_W-1:0] gn_slot = gn_tag[e][SLOT_W:1];
      wire gn_par = gn_tag[e][0];
      reg [ITER-1:0] givens_dirs_reg;
      reg [MANT_W-1:0] init_value_reg;

      always @(posedge clk) begin
        givens_dirs_reg <= dirs_givens[gn_beam][rom_row[gn_slot]][~gn_par];
        init_value_reg  <= diag_reg[gn_beam];
      end

      lsbf_solver_engine #(
          .MANT_W(MANT_W),
          .GUARD (GUARD),
          .ITER  (ITER),
          .DEPTH (DEPTH),
          .TAG_W (TAG_W)
      ) u_engine (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctl_rst      (ctl_rst),
          .op_valid     (op_valid),
          .op_boundary  (boundary),
          .op_init      (op_init),
          .op_tag       ({blk_beam, slot_reg, blk_par}),
          .op_raddr     (raddr),
          .op_x_snap    (op_x_snap),
          .snap_rd_data (snap_x),
          .op_xaddr     (xaddr),
          .op_phase_dirs(phase_dirs),
          .ph_valid     (ph_valid[e]),
          .ph_boundary  (ph_boundary[e]),
          .ph_tag       (ph_tag[e]),
          .ph_dirs      (ph_dirs[e]),
          .gn_tag       (gn_tag[e]),
          .gv_dirs      (givens_dirs_reg),
          .gv_init_value(init_value_reg),
          .xw_en        (xw_en_reg[e]),
          .xw_addr      (xw_addr_reg[e]),
          .xw_data      (xw_data_reg[e]),
          .qr_rd        (qr_rd[e]),
          .sv_rd_en     (sv_rd_en[e]),
          .sv_rd_addr   (sv_rd_addr[e*ADDR_W+:ADDR_W]),
          .sv_rd_data   (sv_rd_data[e*CPLX_W+:CPLX_W]),
          .res_valid    (res_valid[e]),
          .res_boundary (res_boundary[e]),
          .res_tag      (res_tag[e]),
          .res_x        (res_x[e]),
          .res_dirs     (res_dirs[e])
      );

      wire [BEAM_W-1:0] res_beam = res_tag[e][TAG_W-1:TAG_W-BEAM_W];
      wire [SLOT_W-1:0] res_slot = res_tag[e][SLOT_W:1];

      // Address the passed-on row by its consumer
      assign x_send[e] = res_valid[e] && !res_boundary[e];
      assign x_bank[e] = rom_next_bank[res_slot];
      assign x_addr[e] = x_base(
          res_tag[e][0], res_beam
      ) + {{(XADDR_W - SLOT_W) {1'b0}}, rom_next_slot[res_slot]};
    end
  endgenerate

  // Record each boundary's directions for the rest of its row
  genvar i;
  genvar p;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      localparam WRITER = row_start(i) % ENGINES;
      localparam WRITER_SLOT_INT = row_start(i) / ENGINES;
      localparam [SLOT_W-1:0] WRITER_SLOT = WRITER_SLOT_INT[SLOT_W-1:0];
      wire ph_write = ph_valid[WRITER] && ph_boundary[WRITER] &&
          ph_tag[WRITER][SLOT_W:1] == WRITER_SLOT;
      wire res_write = res_valid[WRITER] && res_boundary[WRITER] &&
          res_tag[WRITER][SLOT_W:1] == WRITER_SLOT;
      for (b = 0; b < N_BEAM; b = b + 1) begin : g_beam
        for (p = 0; p < 2; p = p + 1) begin : g_par
          localparam [BEAM_W-1:0] BEAM_ID = b;
          localparam [0:0] PAR_ID = p;
          reg [  ITER:0] phase_reg;
          reg [ITER-1:0] givens_reg;

          always @(posedge clk) begin
            if (ph_write && ph_tag[WRITER][TAG_W-1:TAG_W-BEAM_W] == BEAM_ID && ph_tag[WRITER][0] == PAR_ID) begin
              phase_reg <= ph_dirs[WRITER];
            end
            if (res_write && res_tag[WRITER][TAG_W-1:TAG_W-BEAM_W] == BEAM_ID &&
                res_tag[WRITER][0] == PAR_ID) begin
              givens_reg <= res_dirs[WRITER];
            end
          end

          assign dirs_phase[b][i][p]  = phase_reg;
          assign dirs_givens[b][i][p] = givens_reg;
        end
      end
    end
  endgenerate

  // Route each passed-on row to its consumer's bank
  integer source;
  integer sink;
  always @(posedge clk) begin
    for (sink = 0; sink < ENGINES; sink = sink + 1) begin
      xw_addr_reg[sink] <= {XADDR_W{1'b0}};
      xw_data_reg[sink] <= {CPLX_W{1'b0}};
      for (source = 0; source < ENGINES; source = source + 1) begin
        if (x_send[source] && x_bank[source] == sink[ENGINE_W-1:0]) begin
          xw_addr_reg[sink] <= x_addr[source];
          xw_data_reg[sink] <= res_x[source];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      xw_en_reg <= {ENGINES{1'b0}};
    end else begin
      for (sink = 0; sink < ENGINES; sink = sink + 1) begin
        xw_en_reg[sink] <= 1'b0;
        for (source = 0; source < ENGINES; source = source + 1) begin
          if (x_send[source] && x_bank[source] == sink[ENGINE_W-1:0]) xw_en_reg[sink] <= 1'b1;
        end
      end
    end
  end

  assign rd_busy = |qr_rd;

endmodule
