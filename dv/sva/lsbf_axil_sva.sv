// AXI4-Lite slave checks

module lsbf_axil_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        reg_req,
    input logic        reg_we,
    input logic [15:0] reg_addr,
    input logic [31:0] reg_wdata,
    input logic [ 3:0] reg_wstrb,
    input logic        reg_ack,
    input logic        reg_err,
    input logic        rd_pending,
    input logic        issue_wr
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Name the handshakes
  wire  aw_fire = s_axil_awvalid && s_axil_awready;
  wire  w_fire = s_axil_wvalid && s_axil_wready;
  wire  b_fire = s_axil_bvalid && s_axil_bready;
  wire  ar_fire = s_axil_arvalid && s_axil_arready;
  wire  r_fire = s_axil_rvalid && s_axil_rready;
  wire  req_done = reg_req && reg_ack;

  // Track accepted halves until their response
  logic aw_open;
  logic w_open;
  logic ar_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_fire) aw_open <= 1'b1;
      else if (b_fire) aw_open <= 1'b0;
      if (w_fire) w_open <= 1'b1;
      else if (b_fire) w_open <= 1'b0;
      if (ar_fire) ar_open <= 1'b1;
      else if (r_fire) ar_open <= 1'b0;
    end
  end

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the master side: valid held, payload stable
  a_aw_hold :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_hold :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // Check the slave side: valid held, payload stable
  a_b_hold :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Allow one read and one write at a time
  a_aw_one :
  assert property (aw_fire |-> !aw_open);
  a_w_one :
  assert property (w_fire |-> !w_open);
  a_ar_one :
  assert property (ar_fire |-> !ar_open);

  // Respond only after both halves of a write, or after the read address
  a_b_after :
  assert property (s_axil_bvalid |-> aw_open && w_open);
  a_r_after :
  assert property (s_axil_rvalid |-> ar_open);

  // Use OKAY or SLVERR only, and return zero on an error read
  a_bresp_code :
  assert property (s_axil_bvalid |-> s_axil_bresp == OKAY || s_axil_bresp == SLVERR);
  a_rresp_code :
  assert property (s_axil_rvalid |-> s_axil_rresp == OKAY || s_axil_rresp == SLVERR);
  a_rerr_zero :
  assert property (s_axil_rvalid && s_axil_rresp == SLVERR |-> s_axil_rdata == 32'd0);

  // Hold a register request and its payload until acknowledged
  a_req_hold :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) reg_req && !reg_ack |=> reg_req && $stable(
      reg_we
  ) && $stable(
      reg_addr
  ) && (!reg_we || ($stable(
      reg_wdata
  ) && $stable(
      reg_wstrb
  ))));

  // Issue requests only for accepted transfers
  a_req_write :
  assert property (reg_req && reg_we |-> aw_open && w_open && (!s_axil_bvalid || reg_ack));
  a_req_read :
  assert property (reg_req && !reg_we |-> ar_open && (!s_axil_rvalid || reg_ack));

  // Raise the response in the acknowledge cycle
  a_b_rise :
  assert property (req_done && reg_we |-> s_axil_bvalid && s_axil_bresp == (reg_err ? SLVERR : OKAY));
  a_r_rise :
  assert property (req_done && !reg_we |-> s_axil_rvalid && s_axil_rresp == (reg_err ? SLVERR : OKAY));
  a_b_cause :
  assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(s_axil_bvalid) |-> req_done && reg_we);
  a_r_cause :
  assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(s_axil_rvalid) |-> req_done && !reg_we);

  // Give a waiting read the bus before a waiting write
  a_read_first :
  assert property (issue_wr |-> !rd_pending);

  // Keep every ready low during reset
  a_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready);

  // Cover the three write orders
  c_aw_first :
  cover property (aw_fire && !w_fire && !w_open);
  c_w_first :
  cover property (w_fire && !aw_fire && !aw_open);
  c_together :
  cover property (aw_fire && w_fire);
  c_read_and_write :
  cover property (ar_fire && (aw_fire || w_fire));

endmodule

bind lsbf_axil_slave lsbf_axil_sva u_axil_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .reg_req       (reg_req),
    .reg_we        (reg_we),
    .reg_addr      (reg_addr),
    .reg_wdata     (reg_wdata),
    .reg_wstrb     (reg_wstrb),
    .reg_ack       (reg_ack),
    .reg_err       (reg_err),
    .rd_pending    (rd_pending),
    .issue_wr      (issue_wr)
);
