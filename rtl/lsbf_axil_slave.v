// AXI4-Lite slave to register bus

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_axil_slave (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`LSBF_ADDR_W-1:0] s_axil_awaddr,
    // Protection types carry no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [`LSBF_DATA_W-1:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`LSBF_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [`LSBF_DATA_W-1:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,
    output wire                    reg_req,
    output wire                    reg_we,
    output wire [`LSBF_ADDR_W-1:0] reg_addr,
    output wire [`LSBF_DATA_W-1:0] reg_wdata,
    output wire [             3:0] reg_wstrb,
    input  wire                    reg_ack,
    input  wire [`LSBF_DATA_W-1:0] reg_rdata,
    input  wire                    reg_err
);

  // Track the write channel
  reg                     aw_full_reg;
  reg  [`LSBF_ADDR_W-1:0] aw_addr_reg;
  reg                     awready_reg;
  reg                     w_full_reg;
  reg  [`LSBF_DATA_W-1:0] w_data_reg;
  reg  [             3:0] w_strb_reg;
  reg                     wready_reg;
  reg                     wr_issued_reg;
  reg                     bvalid_reg;
  reg  [             1:0] bresp_reg;

  // Track the read channel
  reg                     ar_full_reg;
  reg  [`LSBF_ADDR_W-1:0] ar_addr_reg;
  reg                     arready_reg;
  reg                     rd_issued_reg;
  reg                     rvalid_reg;
  reg  [`LSBF_DATA_W-1:0] rdata_reg;
  reg  [             1:0] rresp_reg;

  // Hold the register bus request
  reg                     req_reg;
  reg                     req_we_reg;
  reg  [`LSBF_ADDR_W-1:0] req_addr_reg;
  reg  [`LSBF_DATA_W-1:0] req_wdata_reg;
  reg  [             3:0] req_wstrb_reg;

  // Pass a new response straight out in its acknowledge cycle
  // The register block acknowledges from a register in the cycle in which a
  // write takes effect, so the response leaves through a gate rather than
  // another register to keep that cycle at the port.
  wire                    req_done = req_reg && reg_ack;
  wire                    b_new = req_done && req_we_reg;
  wire                    r_new = req_done && !req_we_reg;
  wire [             1:0] new_resp = reg_err ? `LSBF_RESP_SLVERR : `LSBF_RESP_OKAY;
  wire                    bvalid = bvalid_reg || b_new;
  wire                    rvalid = rvalid_reg || r_new;

  // Name the handshakes
  wire                    aw_fire = s_axil_awvalid && s_axil_awready;
  wire                    w_fire = s_axil_wvalid && s_axil_wready;
  wire                    b_fire = bvalid && s_axil_bready;
  wire                    ar_fire = s_axil_arvalid && s_axil_arready;
  wire                    r_fire = rvalid && s_axil_rready;

  // Predict buffer occupancy
  wire                    aw_full_next = aw_fire || (aw_full_reg && !b_fire);
  wire                    w_full_next = w_fire || (w_full_reg && !b_fire);
  wire                    ar_full_next = ar_fire || (ar_full_reg && !r_fire);

  // Pick the next request, read first
  wire                    rd_pending = ar_full_reg && !rd_issued_reg;
  wire                    wr_pending = aw_full_reg && w_full_reg && !wr_issued_reg;
  wire                    bus_free = !req_reg || reg_ack;
  wire                    issue_rd = bus_free && rd_pending;
  wire                    issue_wr = bus_free && !rd_pending && wr_pending;

  // Capture AW and W
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      awready_reg <= 1'b0;
      wready_reg  <= 1'b0;
    end else begin
      aw_full_reg <= aw_full_next;
      w_full_reg  <= w_full_next;
      awready_reg <= !aw_full_next;
      wready_reg  <= !w_full_next;
    end
  end

  always @(posedge clk) begin
    if (aw_fire) aw_addr_reg <= s_axil_awaddr;
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Capture AR
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_full_reg <= 1'b0;
      arready_reg <= 1'b0;
    end else begin
      ar_full_reg <= ar_full_next;
      arready_reg <= !ar_full_next;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) ar_addr_reg <= s_axil_araddr;
  end

  // Issue requests and hold them until acknowledged
  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg       <= 1'b0;
      req_we_reg    <= 1'b0;
      rd_issued_reg <= 1'b0;
      wr_issued_reg <= 1'b0;
    end else begin
      if (issue_rd || issue_wr) req_reg <= 1'b1;
      else if (req_done) req_reg <= 1'b0;

      if (issue_rd) req_we_reg <= 1'b0;
      else if (issue_wr) req_we_reg <= 1'b1;

      if (issue_rd) rd_issued_reg <= 1'b1;
      else if (r_fire) rd_issued_reg <= 1'b0;

      if (issue_wr) wr_issued_reg <= 1'b1;
      else if (b_fire) wr_issued_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_rd) begin
      req_addr_reg <= ar_addr_reg;
    end else if (issue_wr) begin
      req_addr_reg  <= aw_addr_reg;
      req_wdata_reg <= w_data_reg;
      req_wstrb_reg <= w_strb_reg;
    end
  end

  // Hold a response the master has not taken
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
      bresp_reg  <= `LSBF_RESP_OKAY;
    end else if (b_new) begin
      bvalid_reg <= !s_axil_bready;
      bresp_reg  <= new_resp;
    end else if (b_fire) begin
      bvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rresp_reg  <= `LSBF_RESP_OKAY;
      rdata_reg  <= {`LSBF_DATA_W{1'b0}};
    end else if (r_new) begin
      rvalid_reg <= !s_axil_rready;
      rresp_reg  <= new_resp;
      rdata_reg  <= reg_rdata;
    end else if (r_fire) begin
      rvalid_reg <= 1'b0;
    end
  end

  // Ready outputs are also forced low by rst_n so that they are low in the
  // first reset cycle, before the registers have seen a clock edge.
  assign s_axil_awready = awready_reg && rst_n;
  assign s_axil_wready  = wready_reg && rst_n;
  assign s_axil_arready = arready_reg && rst_n;

  assign s_axil_bvalid  = bvalid;
  assign s_axil_bresp   = bvalid_reg ? bresp_reg : new_resp;
  assign s_axil_rvalid  = rvalid;
  assign s_axil_rdata   = rvalid_reg ? rdata_reg : reg_rdata;
  assign s_axil_rresp   = rvalid_reg ? rresp_reg : new_resp;

  assign reg_req        = req_reg;
  assign reg_we         = req_we_reg;
  assign reg_addr       = req_addr_reg;
  assign reg_wdata      = req_wdata_reg;
  assign reg_wstrb      = req_wstrb_reg;

endmodule
