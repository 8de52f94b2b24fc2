// Reset buffer wrapper: one kept buffer cell of the library, which drives the
// reset of one unit. Simulation takes the cell's model from the macro models.

module lsbf_rst_buf (
    input  wire rst_n_in,
    output wire rst_n_out
);

  (* dont_touch = "true" *)
  BUFx12f_ASAP7_75t_R u_cell (
      .A(rst_n_in),
      .Y(rst_n_out)
  );

endmodule
