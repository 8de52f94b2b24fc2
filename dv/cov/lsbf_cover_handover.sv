// Landshut-BF scheduler cover points

`include "lsbf_defs.vh"

// Navigation alarm while a handover is queued
module lsbf_handover_cover (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    geo_alarm,
    input logic [`LSBF_DATA_W-1:0] ho_status
);

  localparam int QUEUED = 28;

  // Any cycle of the alarm with a handover queued
  c_alarm_across_handover : cover property (@(posedge clk) disable iff (!rst_n)
      geo_alarm && ho_status[QUEUED]);

endmodule

bind lsbf_handover lsbf_handover_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .geo_alarm(geo_alarm),
    .ho_status(ho_status)
);
