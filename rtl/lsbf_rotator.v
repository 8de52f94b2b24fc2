// Receive derotator

`include "lsbf_defs.vh"

module lsbf_rotator #(
    parameter N_BEAM = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  rx_rst,
    input  wire                                  in_valid,
    input  wire [                `LSBF_TS_W-1:0] in_ts,
    input  wire [`LSBF_ROT_IN_CPLX_W*N_BEAM-1:0] in_data,
    input  wire [                    N_BEAM-1:0] in_sat,
    input  wire [     `LSBF_SINCOS_W*N_BEAM-1:0] in_cos,
    input  wire [     `LSBF_SINCOS_W*N_BEAM-1:0] in_sin,
    output wire                                  out_valid,
    output wire [                `LSBF_TS_W-1:0] out_ts,
    output wire [       `LSBF_CPLX_W*N_BEAM-1:0] out_data,
    output wire [                    N_BEAM-1:0] out_sat
);

  localparam IN_W = `LSBF_ROT_IN_W;
  localparam IN_CPLX_W = `LSBF_ROT_IN_CPLX_W;
  localparam SINCOS_W = `LSBF_SINCOS_W;
  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam SHIFT = `LSBF_ROT_SHIFT;
  localparam LATENCY = `LSBF_LAT_ROT;
  localparam PROD_W = IN_W + SINCOS_W + 1;
  localparam ROUND_W = PROD_W - SHIFT;

  localparam signed [ROUND_W-1:0] SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  reg  [LATENCY-1:0] valid_reg;
  wire [ N_BEAM-1:0] in_sat_late;

  function overflows;
    input [ROUND_W-1:0] value;
    begin
      overflows = ($signed(value) > SAMPLE_MAX) || ($signed(value) < SAMPLE_MIN);
    end
  endfunction

  function [SAMPLE_W-1:0] saturate;
    input [ROUND_W-1:0] value;
    begin
      if ($signed(value) > SAMPLE_MAX) saturate = SAMPLE_MAX[SAMPLE_W-1:0];
      else if ($signed(value) < SAMPLE_MIN) saturate = SAMPLE_MIN[SAMPLE_W-1:0];
      else saturate = value[SAMPLE_W-1:0];
    end
  endfunction

  // Carry the valid bit, cleared by the receive reset
  always @(posedge clk) begin
    if (!rst_n || rx_rst) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  // Carry the timestamp and the combiner's saturation flags
  lsbf_delay #(
      .WIDTH(`LSBF_TS_W),
      .DEPTH(LATENCY),
      .RESET(0)
  ) u_ts_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_ts),
      .out_data(out_ts)
  );

  lsbf_delay #(
      .WIDTH(N_BEAM),
      .DEPTH(LATENCY - 1),
      .RESET(0)
  ) u_sat_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_sat),
      .out_data(in_sat_late)
  );

  genvar b;
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_beam
      wire [  PROD_W-1:0] prod_i;
      wire [  PROD_W-1:0] prod_q;
      reg  [ ROUND_W-1:0] round_i_reg;
      reg  [ ROUND_W-1:0] round_q_reg;
      reg  [SAMPLE_W-1:0] out_i_reg;
      reg  [SAMPLE_W-1:0] out_q_reg;
      reg                 sat_reg;

      // Multiply by the conjugate of (cos, sin), the operands registered next to each product
      // The multiplier forms a*b, so I and Q of z are swapped on the way in
      // and out: (zq + j zi)(C + j S) = (zq C - zi S) + j (zi C + zq S).
      // The products are registered in carry-save form because the lower
      // half product's carry-propagate add missed the clock in full-chip timing.
      lsbf_cmul_copies #(
          .A_W   (IN_W),
          .B_W   (SINCOS_W),
          .STAGES(3),
          .SAVED (1)
      ) u_cmul (
          .clk (clk),
          .a_re(in_data[b*IN_CPLX_W+IN_W+:IN_W]),
          .a_im(in_data[b*IN_CPLX_W+:IN_W]),
          .b_re(in_cos[b*SINCOS_W+:SINCOS_W]),
          .b_im(in_sin[b*SINCOS_W+:SINCOS_W]),
          .p_re(prod_q),
          .p_im(prod_i)
      );

      // Round half up at the output's last bit
      always @(posedge clk) begin
        round_i_reg <= prod_i[PROD_W-1:SHIFT] + {{(ROUND_W - 1) {1'b0}}, prod_i[SHIFT-1]};
        round_q_reg <= prod_q[PROD_W-1:SHIFT] + {{(ROUND_W - 1) {1'b0}}, prod_q[SHIFT-1]};
      end

      // Saturate to 16 bits and merge the combiner's flag
      always @(posedge clk) begin
        out_i_reg <= saturate(round_i_reg);
        out_q_reg <= saturate(round_q_reg);
        sat_reg   <= in_sat_late[b] | overflows(round_i_reg) | overflows(round_q_reg);
      end

      assign out_sat[b] = sat_reg;
      assign out_data[b*CPLX_W+:CPLX_W] = {out_q_reg, out_i_reg};
    end
  endgenerate

  assign out_valid = valid_reg[LATENCY-1];

endmodule
