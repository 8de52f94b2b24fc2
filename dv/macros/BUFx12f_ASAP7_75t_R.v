// Behavioural model of the BUFx12f_ASAP7_75t_R buffer cell

module BUFx12f_ASAP7_75t_R (
    input  wire A,
    output wire Y
);

  assign Y = A;

endmodule
