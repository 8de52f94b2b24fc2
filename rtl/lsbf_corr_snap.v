// Correlator snapshots

`include "lsbf_defs.vh"

module lsbf_corr_snap #(
    parameter N_ELEM = 16,
    parameter N_TAP  = 3
) (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    input  wire                                                       clear,
    input  wire [`LSBF_CPLX_W*N_ELEM*(N_TAP+`LSBF_SNAP_GROUPS-1)-1:0] x_line,
    input  wire [                      `LSBF_LTAP_W*N_ELEM*N_TAP-1:0] taps,
    input  wire                                                       start,
    input  wire [                                 `LSBF_STRIDE_W-1:0] stride,
    output wire                                                       row_wr_en,
    output wire [                               `LSBF_SNAP_IDX_W-1:0] row_wr_index,
    output wire [                            `LSBF_CPLX_W*N_ELEM-1:0] row_wr_data,
    output wire [                                  `LSBF_SNAPE_W-1:0] energy,
    output wire                                                       done
);

  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam TAP_W = `LSBF_LTAP_W;
  localparam TAP_FRAC = `LSBF_LTAP_FRAC;
  localparam GROUPS = `LSBF_SNAP_GROUPS;
  localparam LINE = N_TAP + GROUPS - 1;
  localparam PER_GROUP = (N_ELEM + GROUPS - 1) / GROUPS;
  localparam PAD_ELEM = PER_GROUP * GROUPS;
  localparam GROUP_W = 2;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};
  localparam IDX_W = `LSBF_SNAP_IDX_W;
  localparam STRIDE_W = `LSBF_STRIDE_W;
  localparam PROD_W = SAMPLE_W + TAP_W;
  localparam SUM_W = PROD_W + 3;
  localparam HALF = (N_TAP + 1) / 2;
  localparam SQUARE_W = 2 * SAMPLE_W;
  localparam GROUP_E_W = SQUARE_W + 5;
  localparam ENERGY_W = `LSBF_SNAPE_W;
  localparam [IDX_W-1:0] LAST_ROW = {IDX_W{1'b1}};
  localparam [STRIDE_W-1:0] STRIDE_MIN = `LSBF_STRIDE_MIN;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (TAP_FRAC - 1);
  localparam signed [SUM_W-1:0] SAMPLE_MAX = 32767;
  localparam signed [SUM_W-1:0] SAMPLE_MIN = -32768;

  function signed [SUM_W-1:0] widen;
    input [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // Count the stride and the snapshots
  reg run_reg;
  reg [STRIDE_W-1:0] phase_reg;
  reg [IDX_W-1:0] row_reg;
  reg [STRIDE_W-1:0] stride_reg;
  wire issue = run_reg && phase_reg < GROUPS;
  wire [GROUP_W-1:0] issue_group = phase_reg[GROUP_W-1:0];
  wire row_end = phase_reg == stride_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      run_reg    <= 1'b0;
      phase_reg  <= {STRIDE_W{1'b0}};
      row_reg    <= {IDX_W{1'b0}};
      stride_reg <= STRIDE_MIN;
    end else if (start) begin
      run_reg    <= 1'b1;
      phase_reg  <= {STRIDE_W{1'b0}};
      row_reg    <= {IDX_W{1'b0}};
      stride_reg <= stride < STRIDE_MIN ? STRIDE_MIN : stride;
    end else if (run_reg) begin
      if (row_reg == LAST_ROW && phase_reg == GROUPS - 1) begin
        run_reg <= 1'b0;
      end
      if (row_end) begin
        phase_reg <= {STRIDE_W{1'b0}};
        row_reg   <= row_reg + 1'b1;
      end else begin
        phase_reg <= phase_reg + 1'b1;
      end
    end
  end

  // Filter one group of elements per cycle
  // Group g runs g cycles after the snapshot's tag, so its taps sit g places
  // further down the line.
  genvar slot;
  genvar j;
  wire [CPLX_W*PER_GROUP-1:0] filtered_flat;

  generate
    for (slot = 0; slot < PER_GROUP; slot = slot + 1) begin : g_slot
      reg signed [PROD_W-1:0] prod_i_reg[0:N_TAP-1];
      reg signed [PROD_W-1:0] prod_q_reg[0:N_TAP-1];
      reg signed [SUM_W-1:0] pair_i_reg[0:HALF-1];
      reg signed [SUM_W-1:0] pair_q_reg[0:HALF-1];
      reg signed [SUM_W-1:0] total_i_reg;
      reg signed [SUM_W-1:0] total_q_reg;
      reg signed [SUM_W-1:0] total_i;
      reg signed [SUM_W-1:0] total_q;
      reg [CPLX_W-1:0] sample_reg;
      integer k;

      for (j = 0; j < N_TAP; j = j + 1) begin : g_tap
        reg [CPLX_W-1:0] pick_x;
        reg [TAP_W-1:0] pick_tap;
        reg [CPLX_W-1:0] pick_x_reg;
        reg [TAP_W-1:0] pick_tap_reg;
        integer g;

        always @(*) begin
          pick_x   = {CPLX_W{1'b0}};
          pick_tap = {TAP_W{1'b0}};
          for (g = 0; g < GROUPS; g = g + 1) begin
            if ({30'd0, issue_group} == g && g * PER_GROUP + slot < N_ELEM) begin
              pick_x   = x_line[((g*PER_GROUP+slot)*LINE+g+j)*CPLX_W+:CPLX_W];
              pick_tap = taps[((g*PER_GROUP+slot)*N_TAP+j)*TAP_W+:TAP_W];
            end
          end
        end

        always @(posedge clk) begin
          pick_x_reg   <= pick_x;
          pick_tap_reg <= pick_tap;
        end

        always @(posedge clk) begin
          prod_i_reg[j] <= $signed(pick_x_reg[SAMPLE_W-1:0]) * $signed(pick_tap_reg);
          prod_q_reg[j] <= $signed(pick_x_reg[CPLX_W-1:SAMPLE_W]) * $signed(pick_tap_reg);
        end
      end

      // Sum the taps in pairs, then the pairs
      always @(posedge clk) begin
        for (k = 0; k < HALF; k = k + 1) begin
          if (2 * k + 1 < N_TAP) begin
            pair_i_reg[k] <= widen(prod_i_reg[2*k]) + widen(prod_i_reg[2*k+1]);
            pair_q_reg[k] <= widen(prod_q_reg[2*k]) + widen(prod_q_reg[2*k+1]);
          end else begin
            pair_i_reg[k] <= widen(prod_i_reg[2*k]);
            pair_q_reg[k] <= widen(prod_q_reg[2*k]);
          end
        end
      end

      always @(*) begin
        total_i = ROUND_HALF;
        total_q = ROUND_HALF;
        for (k = 0; k < HALF; k = k + 1) begin
          total_i = total_i + pair_i_reg[k];
          total_q = total_q + pair_q_reg[k];
        end
      end

      always @(posedge clk) begin
        total_i_reg <= total_i >>> TAP_FRAC;
        total_q_reg <= total_q >>> TAP_FRAC;
      end

      // Limit to 16 bits
      always @(posedge clk) begin
        if (total_i_reg > SAMPLE_MAX) sample_reg[SAMPLE_W-1:0] <= SAMPLE_MAX[SAMPLE_W-1:0];
        else if (total_i_reg < SAMPLE_MIN) sample_reg[SAMPLE_W-1:0] <= SAMPLE_MIN[SAMPLE_W-1:0];
        else sample_reg[SAMPLE_W-1:0] <= total_i_reg[SAMPLE_W-1:0];
        if (total_q_reg > SAMPLE_MAX) sample_reg[CPLX_W-1:SAMPLE_W] <= SAMPLE_MAX[SAMPLE_W-1:0];
        else if (total_q_reg < SAMPLE_MIN)
          sample_reg[CPLX_W-1:SAMPLE_W] <= SAMPLE_MIN[SAMPLE_W-1:0];
        else sample_reg[CPLX_W-1:SAMPLE_W] <= total_q_reg[SAMPLE_W-1:0];
      end

      assign filtered_flat[slot*CPLX_W+:CPLX_W] = sample_reg;
    end
  endgenerate

  // Carry the group and row down the pipeline
  localparam PIPE = 5;
  reg [PIPE-1:0] valid_pipe_reg;
  reg [GROUP_W*PIPE-1:0] group_pipe_reg;
  reg [IDX_W*PIPE-1:0] row_pipe_reg;
  wire sample_valid = valid_pipe_reg[PIPE-1];
  wire [GROUP_W-1:0] sample_group = group_pipe_reg[(PIPE-1)*GROUP_W+:GROUP_W];
  wire [IDX_W-1:0] sample_row = row_pipe_reg[(PIPE-1)*IDX_W+:IDX_W];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe_reg <= {PIPE{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[PIPE-2:0], issue};
    end
  end

  always @(posedge clk) begin
    group_pipe_reg <= {group_pipe_reg[GROUP_W*(PIPE-1)-1:0], issue_group};
    row_pipe_reg   <= {row_pipe_reg[IDX_W*(PIPE-1)-1:0], row_reg};
  end

  // Assemble the row and write it with the last group
  // The last group goes straight to the RAM, so its part stays unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CPLX_W*PAD_ELEM-1:0] assembly_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // Slots past the last element are padding when N_ELEM is not a multiple of 4
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPLX_W*PAD_ELEM-1:0] row_full;
  /* verilator lint_on UNUSEDSIGNAL */
  integer g;

  always @(posedge clk) begin
    if (sample_valid) begin
      for (g = 0; g < GROUPS - 1; g = g + 1) begin
        if ({30'd0, sample_group} == g) begin
          assembly_reg[g*PER_GROUP*CPLX_W+:PER_GROUP*CPLX_W] <= filtered_flat;
        end
      end
    end
  end

  assign row_full = {
    filtered_flat, assembly_reg[(GROUPS-1)*PER_GROUP*CPLX_W-1:0]
  };

  assign row_wr_en    = sample_valid && sample_group == LAST_GROUP;
  assign row_wr_index = sample_row;
  assign row_wr_data  = row_full[CPLX_W*N_ELEM-1:0];

  // Square each filtered sample
  reg [2*SQUARE_W*PER_GROUP-1:0] square_reg;
  reg [GROUP_E_W-1:0] group_energy_reg;
  reg [GROUP_E_W-1:0] group_sum;
  reg [ENERGY_W-1:0] energy_reg;
  reg square_valid_reg;
  reg group_valid_reg;
  reg last_square_reg;
  reg last_group_reg;
  reg done_reg;
  integer s;

  always @(posedge clk) begin
    for (s = 0; s < PER_GROUP; s = s + 1) begin
      square_reg[2*s*SQUARE_W+:SQUARE_W] <= $signed(
          filtered_flat[s*CPLX_W+:SAMPLE_W]
      ) * $signed(
          filtered_flat[s*CPLX_W+:SAMPLE_W]
      );
      square_reg[(2*s+1)*SQUARE_W+:SQUARE_W] <= $signed(
          filtered_flat[s*CPLX_W+SAMPLE_W+:SAMPLE_W]
      ) * $signed(
          filtered_flat[s*CPLX_W+SAMPLE_W+:SAMPLE_W]
      );
    end
  end

  // Sum the group's squares
  always @(*) begin
    group_sum = {GROUP_E_W{1'b0}};
    for (s = 0; s < 2 * PER_GROUP; s = s + 1) begin
      group_sum = group_sum + {{(GROUP_E_W - SQUARE_W) {1'b0}}, square_reg[s*SQUARE_W+:SQUARE_W]};
    end
  end

  always @(posedge clk) begin
    group_energy_reg <= group_sum;
  end

  // Accumulate over the window
  always @(posedge clk) begin
    if (start) begin
      energy_reg <= {ENERGY_W{1'b0}};
    end else if (group_valid_reg) begin
      energy_reg <= energy_reg + {{(ENERGY_W - GROUP_E_W) {1'b0}}, group_energy_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      square_valid_reg <= 1'b0;
      group_valid_reg  <= 1'b0;
      last_square_reg  <= 1'b0;
      last_group_reg   <= 1'b0;
      done_reg         <= 1'b0;
    end else begin
      square_valid_reg <= sample_valid;
      group_valid_reg  <= square_valid_reg;
      last_square_reg  <= row_wr_en && sample_row == LAST_ROW;
      last_group_reg   <= last_square_reg;
      done_reg         <= last_group_reg;
    end
  end

  assign energy = energy_reg;
  assign done   = done_reg;

endmodule
