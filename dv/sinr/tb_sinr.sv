// Landshut-BF top-level SINR testbench

module tb_sinr #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4,
    parameter int N_TAP  = 3,
    parameter int N_MAST = 64
);

  localparam int DEPTH = 8192;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_sync = 1'b0;

  always #5 clk = ~clk;

  // Block ports
  logic [N_ELEM-1:0] s_elem_tvalid;
  logic [32*N_ELEM-1:0] s_elem_tdata;
  logic [N_BEAM-1:0] s_tx_tready;
  logic s_nav_tready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [N_BEAM-1:0] m_beam_tvalid;
  logic [32*N_BEAM-1:0] m_beam_tdata;
  logic [64*N_BEAM-1:0] m_beam_tuser;
  logic [16*N_BEAM-1:0] m_beam_tid;
  logic [N_ELEM-1:0] m_elem_tvalid;
  logic [32*N_ELEM-1:0] m_elem_tdata;
  logic irq;

  // Time base copy: the tag of the running cycle, and the frame boundary
  longint unsigned now = 0;
  longint boundary = -1;

  // Element samples from the boundary on, one line a tag
  logic [32*N_ELEM-1:0] samples[DEPTH];
  int n_samples = 0;

  string script_path;
  string elem_path;
  string out_path;
  int out_fd;
  longint unsigned max_cycles = 400000;

  lsbf_top #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP),
      .N_MAST(N_MAST)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_sync    (frame_sync),
      .s_elem_tvalid (s_elem_tvalid),
      .s_elem_tdata  (s_elem_tdata),
      .s_tx_tvalid   ('0),
      .s_tx_tready   (s_tx_tready),
      .s_tx_tdata    ('0),
      .s_nav_tvalid  (1'b0),
      .s_nav_tready  (s_nav_tready),
      .s_nav_tdata   ('0),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_beam_tvalid (m_beam_tvalid),
      .m_beam_tdata  (m_beam_tdata),
      .m_beam_tuser  (m_beam_tuser),
      .m_beam_tid    (m_beam_tid),
      .m_elem_tvalid (m_elem_tvalid),
      .m_elem_tdata  (m_elem_tdata),
      .irq           (irq)
  );

  lsbf_axil_master u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .cyc           (now),
      .order         (0),
      .ready_random  (1'b0),
      .m_axil_awaddr (s_axil_awaddr),
      .m_axil_awprot (s_axil_awprot),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_wdata  (s_axil_wdata),
      .m_axil_wstrb  (s_axil_wstrb),
      .m_axil_wvalid (s_axil_wvalid),
      .m_axil_wready (s_axil_wready),
      .m_axil_bresp  (s_axil_bresp),
      .m_axil_bvalid (s_axil_bvalid),
      .m_axil_bready (s_axil_bready),
      .m_axil_araddr (s_axil_araddr),
      .m_axil_arprot (s_axil_arprot),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_rdata  (s_axil_rdata),
      .m_axil_rresp  (s_axil_rresp),
      .m_axil_rvalid (s_axil_rvalid),
      .m_axil_rready (s_axil_rready)
  );

  // Drive the sample of each tag in its own cycle. now reads the previous cycle's tag here,
  // because it changes only through this nonblocking assignment.
  always @(posedge clk) begin
    longint unsigned tag;
    longint index;
    tag = rst_n ? now + 1 : 0;
    now <= tag;
    index = (boundary < 0) ? -1 : longint'(tag) - boundary;
    s_elem_tvalid <= '1;
    if (index >= 0 && index < n_samples) s_elem_tdata <= samples[index];
    else s_elem_tdata <= '0;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (now > max_cycles) $fatal(1, "sinr: watchdog, %0d cycles passed", max_cycles);
  end

  // Register access
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    longint bvalid_tag;
    u_axil.write(addr, data, 4'hF, resp, bvalid_tag);
    if (resp !== RESP_OKAY)
      $error("[%0d] sinr: write %04h = %08h got response %0d", bvalid_tag, addr, data, resp);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output longint rvalid_tag);
    u_axil.read(addr, data, resp, rvalid_tag);
  endtask

  // Read words and log each with its response and the tag RVALID rose in
  task automatic read_block(input logic [15:0] addr, input int count, input int step);
    logic [31:0] data;
    logic [1:0] resp;
    longint rvalid_tag;
    for (int k = 0; k < count; k++) begin
      reg_read(addr + 16'(k * step), data, resp, rvalid_tag);
      $fdisplay(out_fd, "RD %04h %08h %0d %0d", addr + 16'(k * step), data, resp, rvalid_tag);
    end
  endtask

  // Read until the masked word matches, for at most limit cycles
  task automatic poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input int limit);
    logic [31:0] data;
    logic [1:0] resp;
    longint rvalid_tag;
    longint unsigned stop;
    stop = now + longint'(limit);
    forever begin
      reg_read(addr, data, resp, rvalid_tag);
      if ((data & mask) == value) break;
      if (now > stop) begin
        $error("[%0d] sinr: %04h reads %08h, not %08h under %08h within %0d cycles", now, addr,
               data, value, mask, limit);
        break;
      end
    end
    $fdisplay(out_fd, "POLL %04h %08h %0d", addr, data, rvalid_tag);
  endtask

  // Frame pulse in the cycle after next, whose tag becomes the boundary
  task automatic frame();
    @(posedge clk);
    boundary = longint'(now) + 2;
    @(posedge clk);
    frame_sync <= 1'b1;
    @(posedge clk);
    frame_sync <= 1'b0;
    $fdisplay(out_fd, "FRAME %0d", boundary);
  endtask

  // Run the script, one command a line
  task automatic run_script();
    int fd;
    int fields;
    string line;
    string command;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
    int number;
    fd = $fopen(script_path, "r");
    if (fd == 0) $fatal(1, "sinr: cannot open script %s", script_path);
    number = 0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      number++;
      fields = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
      if (fields < 1 || command[0] == "#") continue;
      case (command)
        "write": reg_write(a[15:0], b);
        "read":  read_block(a[15:0], int'(b), int'(c));
        "poll":  poll(a[15:0], b, c, int'(d));
        "wait":  repeat (int'(a)) @(posedge clk);
        "until": while (boundary < 0 || longint'(now) < boundary + longint'(a)) @(posedge clk);
        "frame": frame();
        default: $fatal(1, "sinr: %s line %0d: unknown command %s", script_path, number, command);
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("SCRIPT=%s", script_path)) $fatal(1, "sinr: no +SCRIPT=file given");
    if (!$value$plusargs("ELEM=%s", elem_path)) $fatal(1, "sinr: no +ELEM=file given");
    if (!$value$plusargs("SAMPLES=%d", n_samples)) $fatal(1, "sinr: no +SAMPLES=count given");
    if (!$value$plusargs("OUT=%s", out_path)) $fatal(1, "sinr: no +OUT=file given");
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    if (n_samples > DEPTH) $fatal(1, "sinr: %0d samples, the bench holds %0d", n_samples, DEPTH);
    $readmemh(elem_path, samples, 0, n_samples - 1);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "sinr: cannot write %s", out_path);
    $display("sinr: N_ELEM %0d, %0d element samples, script %s", N_ELEM, n_samples, script_path);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_script();

    $fdisplay(out_fd, "END %0d", now);
    $fclose(out_fd);
    $display("sinr: script done at tag %0d", now);
    $finish;
  end

endmodule
