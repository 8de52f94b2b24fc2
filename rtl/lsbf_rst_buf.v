// Reset buffer wrapper

module lsbf_rst_buf (
    input  wire rst_n_in,
    output wire rst_n_out
);

  // Place one library buffer and keep it, so synthesis neither drops nor resizes it
  (* dont_touch = "true" *)
  BUFx12f_ASAP7_75t_R u_cell (
      .A(rst_n_in),
      .Y(rst_n_out)
  );

endmodule
