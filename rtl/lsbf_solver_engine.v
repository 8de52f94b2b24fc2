// Givens cell engine

module lsbf_solver_engine #(
    parameter MANT_W = 24,
    parameter GUARD  = 4,
    parameter ITER   = 24,
    parameter DEPTH  = 68,
    parameter TAG_W  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire                       op_valid,
    input wire                       op_boundary,
    input wire                       op_init,
    input wire [          TAG_W-1:0] op_tag,
    input wire [  $clog2(DEPTH)-1:0] op_raddr,
    input wire                       op_x_snap,
    input wire [       2*MANT_W-1:0] snap_rd_data,
    input wire [$clog2(2*DEPTH)-1:0] op_xaddr,
    input wire [             ITER:0] op_phase_dirs,

    output wire             ph_valid,
    output wire             ph_boundary,
    output wire [TAG_W-1:0] ph_tag,
    output wire [   ITER:0] ph_dirs,

    output wire [ TAG_W-1:0] gn_tag,
    input  wire [  ITER-1:0] gv_dirs,
    input  wire [MANT_W-1:0] gv_init_value,

    input wire                       xw_en,
    input wire [$clog2(2*DEPTH)-1:0] xw_addr,
    input wire [       2*MANT_W-1:0] xw_data,

    output wire                     qr_rd,
    input  wire                     sv_rd_en,
    input  wire [$clog2(DEPTH)-1:0] sv_rd_addr,
    output wire [     2*MANT_W-1:0] sv_rd_data,

    output wire                res_valid,
    output wire                res_boundary,
    output wire [   TAG_W-1:0] res_tag,
    output wire [2*MANT_W-1:0] res_x,
    output wire [    ITER-1:0] res_dirs
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam XY_W = MANT_W + GUARD + 2;
  localparam PHASE_LAT = ITER + 1;
  localparam GIVENS_LAT = ITER;
  localparam GAIN_LAT = 2;
  localparam SIDE_W = 2 + TAG_W + ADDR_W;
  localparam TAIL_W = 1 + TAG_W + ADDR_W;

  // A control-plane reset drops the rotations in flight
  wire                valid_clear_n = rst_n && !ctl_rst;

  // Issue stage
  reg                 s1_valid;
  reg                 s1_boundary;
  reg                 s1_init;
  reg  [   TAG_W-1:0] s1_tag;
  reg  [  ADDR_W-1:0] s1_raddr;
  reg                 s1_x_snap;
  reg  [      ITER:0] s1_phase_dirs;

  wire [2*MANT_W-1:0] xbank_rd_data;

  always @(posedge clk) begin
    if (!valid_clear_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= op_valid;
    end
  end

  always @(posedge clk) begin
    s1_boundary   <= op_boundary;
    s1_init       <= op_init;
    s1_tag        <= op_tag;
    s1_raddr      <= op_raddr;
    s1_x_snap     <= op_x_snap;
    s1_phase_dirs <= op_phase_dirs;
  end

  // Keep the banks idle in reset, because the first edge still sees the state from before it
  lsbf_ram_1r1w #(
      .DEPTH(2 * DEPTH),
      .WIDTH(2 * MANT_W)
  ) u_xbank (
      .clk    (clk),
      .wr_en  (xw_en && rst_n),
      .wr_addr(xw_addr),
      .wr_data(xw_data),
      .rd_en  (op_valid && rst_n),
      .rd_addr(op_xaddr),
      .rd_data(xbank_rd_data)
  );

  // Widen a mantissa into the CORDIC format
  function [XY_W-1:0] widen;
    input [MANT_W-1:0] value;
    begin
      widen = {{2{value[MANT_W-1]}}, value, {GUARD{1'b0}}};
    end
  endfunction

  // Round back to a mantissa. The triangle's bound leaves the dropped upper
  // bits equal to the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  function [MANT_W-1:0] narrow;
    input [XY_W-1:0] value;
    reg [XY_W-1:0] rounded;
    begin
      rounded = value + {{(XY_W - GUARD) {1'b0}}, 1'b1, {(GUARD - 1) {1'b0}}};
      narrow  = rounded[GUARD+MANT_W-1:GUARD];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Phase step
  // The snapshot entry arrives from its bank with the passed-on row
  wire [2*MANT_W-1:0] x_in = s1_x_snap ? snap_rd_data : xbank_rd_data;
  wire [    XY_W-1:0] phase_x;
  wire [    XY_W-1:0] phase_y;
  wire [      ITER:0] phase_dirs;

  lsbf_cordic_replay #(
      .XY_W(XY_W),
      .ITER(ITER),
      .FOLD(1)
  ) u_phase (
      .clk      (clk),
      .in_vector(s1_boundary),
      .in_x     (widen(x_in[MANT_W-1:0])),
      .in_y     (widen(x_in[2*MANT_W-1:MANT_W])),
      .in_dirs  (s1_phase_dirs),
      .out_x    (phase_x),
      .out_y    (phase_y),
      .out_dirs (phase_dirs)
  );

  wire              ph_valid_int;
  wire [SIDE_W-1:0] ph_side;

  lsbf_delay #(
      .WIDTH(1),
      .DEPTH(PHASE_LAT),
      .RESET(1)
  ) u_ph_valid (
      .clk     (clk),
      .rst_n   (valid_clear_n),
      .in_data (s1_valid),
      .out_data(ph_valid_int)
  );

  lsbf_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(PHASE_LAT),
      .RESET(0)
  ) u_ph_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({s1_boundary, s1_init, s1_tag, s1_raddr}),
      .out_data(ph_side)
  );

  wire             ph_boundary_int = ph_side[SIDE_W-1];
  wire [TAG_W-1:0] ph_tag_int = ph_side[ADDR_W+TAG_W-1:ADDR_W];

  assign ph_valid    = ph_valid_int;
  assign ph_boundary = ph_boundary_int;
  assign ph_tag      = ph_tag_int;
  assign ph_dirs     = phase_dirs;

  // Remove the phase gain while the triangle entry is read
  wire [  XY_W-1:0] phase_x_flat;
  wire [  XY_W-1:0] phase_y_flat;
  reg               gain_valid_reg;
  reg  [SIDE_W-1:0] gain_side;
  reg               gv_valid_reg;
  reg  [SIDE_W-1:0] gv_side;

  lsbf_solver_gain #(
      .XY_W(XY_W)
  ) u_phase_x_gain (
      .clk      (clk),
      .in_value (phase_x),
      .out_value(phase_x_flat)
  );

  lsbf_solver_gain #(
      .XY_W(XY_W)
  ) u_phase_y_gain (
      .clk      (clk),
      .in_value (phase_y),
      .out_value(phase_y_flat)
  );

  always @(posedge clk) begin
    gain_side <= ph_side;
    gv_side   <= gain_side;
  end

  always @(posedge clk) begin
    if (!valid_clear_n) begin
      gain_valid_reg <= 1'b0;
      gv_valid_reg   <= 1'b0;
    end else begin
      gain_valid_reg <= ph_valid_int;
      gv_valid_reg   <= gain_valid_reg;
    end
  end

  wire                rbank_qr_rd = gain_valid_reg;
  wire [2*MANT_W-1:0] rbank_rd_data;
  wire [2*MANT_W-1:0] r_new;

  wire                res_valid_int;
  reg  [  TAIL_W-1:0] res_side_reg;

  lsbf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(2 * MANT_W)
  ) u_rbank (
      .clk    (clk),
      .wr_en  (res_valid_int && rst_n),
      .wr_addr(res_side_reg[ADDR_W-1:0]),
      .wr_data(r_new),
      .rd_en  ((rbank_qr_rd | sv_rd_en) && rst_n),
      .rd_addr(rbank_qr_rd ? gain_side[ADDR_W-1:0] : sv_rd_addr),
      .rd_data(rbank_rd_data)
  );

  assign sv_rd_data = rbank_rd_data;
  assign qr_rd      = rbank_qr_rd;

  // Real rotation of the real and imaginary parts
  wire gv_boundary = gv_side[SIDE_W-1];
  wire gv_init = gv_side[SIDE_W-2];
  wire [MANT_W-1:0] r_re_in = gv_init ? (gv_boundary ? gv_init_value : {MANT_W{1'b0}}) :
      rbank_rd_data[MANT_W-1:0];
  wire [MANT_W-1:0] r_im_in = gv_init || gv_boundary ? {MANT_W{1'b0}} :
      rbank_rd_data[2*MANT_W-1:MANT_W];

  // The row's directions and the initial diagonal are looked up by the tag a
  // cycle ahead, so they reach the rotation from registers
  assign gn_tag = gain_side[ADDR_W+TAG_W-1:ADDR_W];

  wire [XY_W-1:0] re_x;
  wire [XY_W-1:0] re_y;
  wire [XY_W-1:0] im_x;
  wire [XY_W-1:0] im_y;
  wire [ITER-1:0] givens_dirs;
  wire [ITER-1:0] im_dirs_unused;

  lsbf_cordic_replay #(
      .XY_W(XY_W),
      .ITER(ITER),
      .FOLD(0)
  ) u_givens_re (
      .clk      (clk),
      .in_vector(gv_boundary),
      .in_x     (widen(r_re_in)),
      .in_y     (phase_x_flat),
      .in_dirs  (gv_dirs),
      .out_x    (re_x),
      .out_y    (re_y),
      .out_dirs (givens_dirs)
  );

  lsbf_cordic_replay #(
      .XY_W(XY_W),
      .ITER(ITER),
      .FOLD(0)
  ) u_givens_im (
      .clk      (clk),
      .in_vector(1'b0),
      .in_x     (widen(r_im_in)),
      .in_y     (gv_boundary ? {XY_W{1'b0}} : phase_y_flat),
      .in_dirs  (gv_dirs),
      .out_x    (im_x),
      .out_y    (im_y),
      .out_dirs (im_dirs_unused)
  );

  wire              rot_valid;
  wire [TAIL_W-1:0] rot_side;

  lsbf_delay #(
      .WIDTH(1),
      .DEPTH(GIVENS_LAT),
      .RESET(1)
  ) u_rot_valid (
      .clk     (clk),
      .rst_n   (valid_clear_n),
      .in_data (gv_valid_reg),
      .out_data(rot_valid)
  );

  lsbf_delay #(
      .WIDTH(TAIL_W),
      .DEPTH(GIVENS_LAT),
      .RESET(0)
  ) u_rot_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({gv_side[SIDE_W-1], gv_side[TAIL_W-2:0]}),
      .out_data(rot_side)
  );

  // Remove the rotation gain
  wire [  XY_W-1:0] re_x_flat;
  wire [  XY_W-1:0] re_y_flat;
  wire [  XY_W-1:0] im_x_flat;
  wire [  XY_W-1:0] im_y_flat;
  wire [  ITER-1:0] comp_dirs;
  wire              comp_valid;
  wire [TAIL_W-1:0] comp_side;

  lsbf_solver_gain #(
      .XY_W(XY_W)
  ) u_re_x_gain (
      .clk      (clk),
      .in_value (re_x),
      .out_value(re_x_flat)
  );

  lsbf_solver_gain #(
      .XY_W(XY_W)
  ) u_re_y_gain (
      .clk      (clk),
      .in_value (re_y),
      .out_value(re_y_flat)
  );

  lsbf_solver_gain #(
      .XY_W(XY_W)
  ) u_im_x_gain (
      .clk      (clk),
      .in_value (im_x),
      .out_value(im_x_flat)
  );

  lsbf_solver_gain #(
      .XY_W(XY_W)
  ) u_im_y_gain (
      .clk      (clk),
      .in_value (im_y),
      .out_value(im_y_flat)
  );

  lsbf_delay #(
      .WIDTH(1),
      .DEPTH(GAIN_LAT),
      .RESET(1)
  ) u_comp_valid (
      .clk     (clk),
      .rst_n   (valid_clear_n),
      .in_data (rot_valid),
      .out_data(comp_valid)
  );

  lsbf_delay #(
      .WIDTH(ITER + TAIL_W),
      .DEPTH(GAIN_LAT),
      .RESET(0)
  ) u_comp_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({givens_dirs, rot_side}),
      .out_data({comp_dirs, comp_side})
  );

  // Round the new entry and the row passed on
  reg [2*MANT_W-1:0] r_new_reg;
  reg [2*MANT_W-1:0] x_out_reg;
  reg [    ITER-1:0] res_dirs_reg;
  reg                res_valid_reg;

  always @(posedge clk) begin
    r_new_reg[MANT_W-1:0] <= narrow(re_x_flat);
    r_new_reg[2*MANT_W-1:MANT_W] <= comp_side[TAIL_W-1] ? {MANT_W{1'b0}} : narrow(im_x_flat);
    x_out_reg <= {narrow(im_y_flat), narrow(re_y_flat)};
    res_dirs_reg <= comp_dirs;
    res_side_reg <= comp_side;
  end

  always @(posedge clk) begin
    if (!valid_clear_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= comp_valid;
    end
  end

  assign res_valid_int = res_valid_reg;
  assign r_new         = r_new_reg;

  assign res_valid     = res_valid_reg;
  assign res_boundary  = res_side_reg[TAIL_W-1];
  assign res_tag       = res_side_reg[ADDR_W+TAG_W-1:ADDR_W];
  assign res_x         = x_out_reg;
  assign res_dirs      = res_dirs_reg;

endmodule
