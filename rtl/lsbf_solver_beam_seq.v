// Solve sequencer of one beam

module lsbf_solver_beam_seq #(
    parameter N_ELEM = 16,
    parameter LANES = 1,
    parameter ELEM_W = 4,
    parameter IDX_W = 5,
    parameter CELL_W = 8,
    parameter QR_LAT = 57,
    parameter RECIP_LAT = 25
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire start,
    input wire rd_busy,
    input wire lane_grant,
    input wire scale_grant,
    input wire final_grant,
    input wire report,

    output reg               lane_req,
    output reg  [       1:0] lane_type,
    output reg               scale_req,
    output reg  [       1:0] scale_type,
    output wire              final_req,
    output wire [ELEM_W-1:0] index,
    output wire [ELEM_W-1:0] scale_index,
    output wire [ IDX_W-1:0] chunk,
    output wire [CELL_W-1:0] row_cell,
    output wire              clearing,
    output wire              scaling,
    output wire              weighing
);

  localparam N = N_ELEM;
  localparam LAST_INT = N - 1;
  localparam [ELEM_W-1:0] LAST_ELEM = LAST_INT[ELEM_W-1:0];
  localparam [IDX_W-1:0] N_IDX = N[IDX_W-1:0];
  localparam [IDX_W-1:0] LANES_IDX = LANES[IDX_W-1:0];
  localparam [CELL_W-1:0] N_CELL = N[CELL_W-1:0];

  // A dependent operation issues WAIT + 2 cycles after the one it reads from.
  // Scale results are written 8 cycles after issue and read 1 cycle after
  // issue, AXPY results 5 and 1, dot sums 7 and 1, so the waits below are the
  // shortest safe ones. q and the reciprocals take longer.
  localparam WAIT_LANE = 3;
  localparam WAIT_DOT = 5;
  localparam WAIT_SCALE = 6;
  localparam WAIT_Q = 11;
  localparam WAIT_RECIP = RECIP_LAT + 6;
  localparam WAIT_LEAD = 2;
  // The next forward result issues 5 cycles after the first chunk of a row
  localparam WAIT_NEXT = WAIT_LANE + 1;

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_WAIT = 5'd1;
  localparam [4:0] S_DIAG = 5'd2;
  localparam [4:0] S_DIAGW = 5'd3;
  localparam [4:0] S_EXP = 5'd4;
  localparam [4:0] S_INIT = 5'd5;
  localparam [4:0] S_INITW = 5'd6;
  localparam [4:0] S_YC = 5'd7;
  localparam [4:0] S_YCW = 5'd8;
  localparam [4:0] S_AX = 5'd9;
  localparam [4:0] S_AXW = 5'd10;
  localparam [4:0] S_QW = 5'd11;
  localparam [4:0] S_QREC = 5'd12;
  localparam [4:0] S_DOT = 5'd13;
  localparam [4:0] S_DOTW = 5'd14;
  localparam [4:0] S_UC = 5'd15;
  localparam [4:0] S_UCW = 5'd16;
  localparam [4:0] S_WPREP = 5'd17;
  localparam [4:0] S_WC = 5'd18;
  localparam [4:0] S_WCW = 5'd19;
  localparam [4:0] S_FINAL = 5'd20;
  localparam [4:0] S_REPORT = 5'd21;
  localparam [4:0] S_AXR = 5'd22;

  localparam [1:0] LANE_DIAG = 2'd0;
  localparam [1:0] LANE_AXPY = 2'd1;
  localparam [1:0] LANE_DOT = 2'd2;
  localparam [1:0] LANE_QREC = 2'd3;

  localparam [1:0] SCALE_INIT = 2'd0;
  localparam [1:0] SCALE_Y = 2'd1;
  localparam [1:0] SCALE_U = 2'd2;
  localparam [1:0] SCALE_W = 2'd3;

  reg [4:0] state_reg;
  reg [ELEM_W-1:0] index_reg;
  reg [IDX_W-1:0] chunk_reg;
  reg [CELL_W-1:0] row_cell_reg;
  reg [6:0] wait_reg;
  reg [ELEM_W-1:0] next_index_reg;
  reg chunks_left_reg;
  reg next_issued_reg;

  // Request the next operation of the state
  always @(*) begin
    lane_req   = 1'b0;
    scale_req  = 1'b0;
    lane_type  = LANE_DIAG;
    scale_type = SCALE_INIT;
    case (state_reg)
      S_DIAG:  lane_req = !rd_busy;
      S_AX: begin
        lane_req  = !rd_busy;
        lane_type = LANE_AXPY;
      end
      S_AXR: begin
        lane_req   = chunks_left_reg && !rd_busy;
        lane_type  = LANE_AXPY;
        scale_req  = !next_issued_reg && wait_reg == 7'd0;
        scale_type = SCALE_Y;
      end
      S_DOT: begin
        lane_req  = !rd_busy;
        lane_type = LANE_DOT;
      end
      S_QREC: begin
        lane_req  = 1'b1;
        lane_type = LANE_QREC;
      end
      S_INIT:  scale_req = 1'b1;
      S_YC: begin
        scale_req  = 1'b1;
        scale_type = SCALE_Y;
      end
      S_UC: begin
        scale_req  = 1'b1;
        scale_type = SCALE_U;
      end
      S_WC: begin
        scale_req  = 1'b1;
        scale_type = SCALE_W;
      end
      default: ;
    endcase
  end

  // Walk the diagonal, the forward rows and the backward rows
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      state_reg       <= S_IDLE;
      wait_reg        <= 7'd0;
      index_reg       <= {ELEM_W{1'b0}};
      next_index_reg  <= {ELEM_W{1'b0}};
      chunks_left_reg <= 1'b0;
      next_issued_reg <= 1'b0;
      chunk_reg       <= {IDX_W{1'b0}};
      row_cell_reg    <= {CELL_W{1'b0}};
    end else begin
      if (wait_reg != 7'd0) wait_reg <= wait_reg - 1'b1;
      case (state_reg)
        S_IDLE:
        if (start) begin
          state_reg <= S_WAIT;
          wait_reg  <= QR_LAT[6:0];
        end
        S_WAIT:
        if (wait_reg == 7'd0) begin
          state_reg    <= S_DIAG;
          index_reg    <= {ELEM_W{1'b0}};
          row_cell_reg <= {CELL_W{1'b0}};
        end
        S_DIAG:
        if (lane_grant) begin
          row_cell_reg <= row_cell_reg + N_CELL - {{(CELL_W - ELEM_W) {1'b0}}, index_reg};
          index_reg <= index_reg + 1'b1;
          if (index_reg == LAST_ELEM) begin
            state_reg <= S_DIAGW;
            wait_reg  <= WAIT_RECIP[6:0];
          end
        end
        S_DIAGW:  if (wait_reg == 7'd0) state_reg <= S_EXP;
        S_EXP: begin
          state_reg <= S_INIT;
          index_reg <= {ELEM_W{1'b0}};
        end
        S_INIT:
        if (scale_grant) begin
          index_reg <= index_reg + 1'b1;
          if (index_reg == LAST_ELEM) begin
            state_reg <= S_INITW;
            wait_reg  <= 7'd2;
          end
        end
        S_INITW:
        if (wait_reg == 7'd0) begin
          state_reg    <= S_YC;
          index_reg    <= {ELEM_W{1'b0}};
          row_cell_reg <= {CELL_W{1'b0}};
        end
        S_YC:
        if (scale_grant) begin
          state_reg <= S_YCW;
          wait_reg  <= WAIT_SCALE[6:0];
        end
        S_YCW:
        if (wait_reg == 7'd0) begin
          if (index_reg == LAST_ELEM) begin
            state_reg <= S_QW;
            wait_reg  <= WAIT_Q[6:0];
          end else begin
            state_reg <= S_AX;
            chunk_reg <= {{(IDX_W - ELEM_W) {1'b0}}, index_reg} + 1'b1;
          end
        end
        S_AX:
        if (lane_grant) begin
          chunk_reg <= chunk_reg + LANES_IDX;
          if (chunk_reg + LANES_IDX >= N_IDX) begin
            state_reg <= S_AXW;
            wait_reg  <= WAIT_LANE[6:0];
          end else begin
            // The next forward result needs only this first chunk, so it is
            // computed while the rest of the row is updated
            state_reg       <= S_AXR;
            wait_reg        <= WAIT_NEXT[6:0];
            next_index_reg  <= index_reg + 1'b1;
            chunks_left_reg <= 1'b1;
            next_issued_reg <= 1'b0;
          end
        end
        S_AXR: begin
          if (lane_grant) begin
            chunk_reg <= chunk_reg + LANES_IDX;
            if (chunk_reg + LANES_IDX >= N_IDX) chunks_left_reg <= 1'b0;
          end
          if (scale_grant) begin
            next_issued_reg <= 1'b1;
            wait_reg        <= WAIT_SCALE[6:0];
          end
          if (next_issued_reg && wait_reg == 7'd0 && !chunks_left_reg) begin
            index_reg    <= next_index_reg;
            row_cell_reg <= row_cell_reg + N_CELL - {{(CELL_W - ELEM_W) {1'b0}}, index_reg};
            if (next_index_reg == LAST_ELEM) begin
              state_reg <= S_QW;
              wait_reg  <= WAIT_Q[6:0];
            end else begin
              state_reg <= S_AX;
              chunk_reg <= {{(IDX_W - ELEM_W) {1'b0}}, next_index_reg} + 1'b1;
            end
          end
        end
        S_AXW:
        if (wait_reg == 7'd0) begin
          state_reg <= S_YC;
          row_cell_reg <= row_cell_reg + N_CELL - {{(CELL_W - ELEM_W) {1'b0}}, index_reg};
          index_reg <= index_reg + 1'b1;
        end
        S_QW:     if (wait_reg == 7'd0) state_reg <= S_QREC;
        S_QREC:
        if (lane_grant) begin
          state_reg <= S_UC;
          index_reg <= LAST_ELEM;
        end
        S_DOT:
        if (lane_grant) begin
          chunk_reg <= chunk_reg + LANES_IDX;
          if (chunk_reg + LANES_IDX >= N_IDX) begin
            state_reg <= S_DOTW;
            wait_reg  <= WAIT_DOT[6:0];
          end
        end
        S_DOTW:   if (wait_reg == 7'd0) state_reg <= S_UC;
        S_UC:
        if (scale_grant) begin
          state_reg <= S_UCW;
          wait_reg  <= WAIT_SCALE[6:0];
        end
        S_UCW:
        if (wait_reg == 7'd0) begin
          if (index_reg == {ELEM_W{1'b0}}) begin
            state_reg <= S_WPREP;
            wait_reg  <= WAIT_LEAD[6:0];
          end else begin
            state_reg <= S_DOT;
            index_reg <= index_reg - 1'b1;
            chunk_reg <= {{(IDX_W - ELEM_W) {1'b0}}, index_reg};
            row_cell_reg <= row_cell_reg - N_CELL - 1'b1 + {{(CELL_W - ELEM_W) {1'b0}}, index_reg};
          end
        end
        S_WPREP:
        if (wait_reg == 7'd0) begin
          state_reg <= S_WC;
          index_reg <= {ELEM_W{1'b0}};
        end
        S_WC:
        if (scale_grant) begin
          index_reg <= index_reg + 1'b1;
          if (index_reg == LAST_ELEM) begin
            state_reg <= S_WCW;
            wait_reg  <= WAIT_SCALE[6:0];
          end
        end
        S_WCW:    if (wait_reg == 7'd0) state_reg <= S_FINAL;
        S_FINAL:  if (final_grant) state_reg <= S_REPORT;
        S_REPORT: if (report) state_reg <= S_IDLE;
        default:  state_reg <= S_IDLE;
      endcase
    end
  end

  assign final_req   = state_reg == S_FINAL;
  assign index       = index_reg;
  assign scale_index = state_reg == S_AXR ? next_index_reg : index_reg;
  assign chunk       = chunk_reg;
  assign row_cell    = row_cell_reg;
  assign clearing    = state_reg == S_WAIT;
  assign scaling     = state_reg == S_EXP;
  assign weighing    = state_reg == S_WPREP;

endmodule
