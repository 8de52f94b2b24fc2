// Handover roles and masts

`include "lsbf_defs.vh"

module lsbf_ho_roles #(
    parameter N_BEAM = 4,
    parameter N_MAST = 64
) (
    input  wire                                   clk,
    input  wire                                   clear,
    input  wire                                   allocate,
    input  wire                                   rotate_now,
    input  wire [       `LSBF_MAST_IDX_MAX_W-1:0] geo_mast_cur,
    output wire [                   2*N_BEAM-1:0] port,
    output wire [`LSBF_MAST_IDX_MAX_W*N_BEAM-1:0] mast,
    output wire [                     N_BEAM-1:0] mast_valid,
    output wire [       `LSBF_MAST_IDX_MAX_W-1:0] ahead_mast,
    output wire [                     N_BEAM-1:0] assigned,
    output wire [                            1:0] ahead_beam,
    output wire [                            1:0] behind_beam,
    output wire [                            1:0] spare_beam,
    output wire [               `LSBF_DATA_W-1:0] map_next,
    output wire [               `LSBF_DATA_W-1:0] map_rotated
);

  localparam DW = `LSBF_DATA_W;
  localparam MW = `LSBF_MAST_IDX_MAX_W;
  localparam PW = 2;
  localparam BW = 2;
  localparam integer LAST_PORT_INT = N_BEAM - 1;
  localparam [PW-1:0] LAST_PORT = LAST_PORT_INT[PW-1:0];
  localparam integer N_MAST_INT = N_MAST;
  localparam [MW+1:0] MAST_LIMIT = N_MAST_INT[MW+1:0];
  localparam integer RX_PORTS_INT = (1 << N_BEAM) - 1;
  localparam [3:0] RX_PORTS = RX_PORTS_INT[3:0];
  localparam [3:0] TX_PORTS = 4'b0011;

  integer b;

  reg [PW*N_BEAM-1:0] port_reg;
  reg [MW*N_BEAM-1:0] mast_reg;
  reg [N_BEAM-1:0] mast_valid_reg;
  reg [MW-1:0] ahead_mast_reg;

  `include "lsbf_beam_bits.vh"

  // Find the beam on a port
  function [BW-1:0] beam_on;
    input [PW*N_BEAM-1:0] ports;
    input [PW-1:0] which;
    integer k;
    begin
      beam_on = {BW{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) begin
        if (ports[k*PW+:PW] == which) begin
          beam_on = k[BW-1:0];
        end
      end
    end
  endfunction

  // Move every beam one role on at a handover
  function [PW*N_BEAM-1:0] rotate;
    input [PW*N_BEAM-1:0] ports;
    integer k;
    reg [PW-1:0] p;
    begin
      rotate = ports;
      for (k = 0; k < N_BEAM; k = k + 1) begin
        p = ports[k*PW+:PW];
        case (p)
          2'd0: rotate[k*PW+:PW] = 2'd1;
          2'd1: rotate[k*PW+:PW] = LAST_PORT;
          2'd2: rotate[k*PW+:PW] = 2'd0;
          default: rotate[k*PW+:PW] = p - 2'd1;
        endcase
      end
    end
  endfunction

  // Build the map word of a role assignment
  function [DW-1:0] map_word;
    input [PW*N_BEAM-1:0] ports;
    integer k;
    reg [PW-1:0] p;
    begin
      map_word = {DW{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) begin
        p = ports[k*PW+:PW];
        map_word[2*p+:2] = k[1:0];
        map_word[16+2*p+:2] = k[1:0];
      end
      map_word[11:8]  = RX_PORTS;
      map_word[27:24] = TX_PORTS & RX_PORTS;
    end
  endfunction

  // Mast served on a port for a given AHEAD mast
  function [MW:0] mast_on;
    input [MW-1:0] ahead;
    input [PW-1:0] which;
    reg [MW+1:0] index;
    begin
      case (which)
        2'd0: index = {2'b00, ahead};
        2'd1: index = {2'b00, ahead} - 1'b1;
        default: index = {2'b00, ahead} + {{MW{1'b0}}, which} - 1'b1;
      endcase
      mast_on[MW-1:0] = index[MW-1:0];
      mast_on[MW] = !index[MW+1] && (index < MAST_LIMIT);
    end
  endfunction

  wire [BW-1:0] behind_now = beam_on(port_reg, 2'd1);

  reg [PW*N_BEAM-1:0] port_next;
  reg [MW*N_BEAM-1:0] mast_next;
  reg [N_BEAM-1:0] mast_valid_next;
  reg [MW-1:0] ahead_next;
  reg [N_BEAM-1:0] assigned_now;
  reg [MW:0] mast_pick;

  always @* begin
    port_next = port_reg;
    ahead_next = ahead_mast_reg;
    assigned_now = {N_BEAM{1'b0}};
    if (allocate) begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        port_next[b*PW+:PW] = b[PW-1:0];
      end
      ahead_next   = geo_mast_cur;
      assigned_now = {N_BEAM{1'b1}};
    end else if (rotate_now) begin
      port_next = rotate(port_reg);
      ahead_next = ahead_mast_reg + 1'b1;
      assigned_now = one_hot(behind_now);
    end
    for (b = 0; b < N_BEAM; b = b + 1) begin
      mast_pick = mast_on(ahead_next, port_next[b*PW+:PW]);
      mast_next[b*MW+:MW] = mast_pick[MW-1:0];
      mast_valid_next[b] = mast_pick[MW];
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      port_reg       <= {(PW * N_BEAM) {1'b0}};
      mast_reg       <= {(MW * N_BEAM) {1'b0}};
      mast_valid_reg <= {N_BEAM{1'b0}};
      ahead_mast_reg <= {MW{1'b0}};
    end else if (allocate || rotate_now) begin
      port_reg       <= port_next;
      mast_reg       <= mast_next;
      mast_valid_reg <= mast_valid_next;
      ahead_mast_reg <= ahead_next;
    end
  end

  assign port        = port_reg;
  assign assigned    = assigned_now;
  assign mast        = mast_reg;
  assign mast_valid  = mast_valid_reg;
  assign ahead_mast  = ahead_mast_reg;
  assign ahead_beam  = beam_on(port_reg, 2'd0);
  assign behind_beam = behind_now;
  assign spare_beam  = beam_on(port_reg, 2'd2);
  assign map_next    = map_word(port_next);
  assign map_rotated = map_word(rotate(port_reg));

endmodule
