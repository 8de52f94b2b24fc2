// Landshut-BF AXI4-Lite master

module lsbf_axil_master (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        cyc,
    input  int                     order,
    input  logic                   ready_random,
    output logic            [15:0] m_axil_awaddr,
    output logic            [ 2:0] m_axil_awprot,
    output logic                   m_axil_awvalid,
    input  logic                   m_axil_awready,
    output logic            [31:0] m_axil_wdata,
    output logic            [ 3:0] m_axil_wstrb,
    output logic                   m_axil_wvalid,
    input  logic                   m_axil_wready,
    input  logic            [ 1:0] m_axil_bresp,
    input  logic                   m_axil_bvalid,
    output logic                   m_axil_bready,
    output logic            [15:0] m_axil_araddr,
    output logic            [ 2:0] m_axil_arprot,
    output logic                   m_axil_arvalid,
    input  logic                   m_axil_arready,
    input  logic            [31:0] m_axil_rdata,
    input  logic            [ 1:0] m_axil_rresp,
    input  logic                   m_axil_rvalid,
    output logic                   m_axil_rready
);

  // A transfer without response for this many cycles is reported and dropped.
  int timeout_cycles = 4000;

  // Response code returned when rst_n cuts a transfer short
  localparam logic [1:0] RESP_ABORTED = 2'b11;

  // Stop the run once the slave has stopped answering
  localparam int TIMEOUTS_FATAL = 3;
  int timeouts = 0;

  bit write_busy = 0;
  bit read_busy = 0;

  // Requests handed to the engines. Callers only post a request and wait, so the protocol code
  // exists once however many call sites a test has.
  bit write_pending = 0;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic [1:0] write_resp;
  longint write_cyc;
  bit read_pending = 0;
  logic [15:0] read_addr;
  logic [31:0] read_data;
  logic [1:0] read_resp;
  longint read_cyc;

  initial begin
    m_axil_awaddr  = '0;
    m_axil_awprot  = '0;
    m_axil_awvalid = 1'b0;
    m_axil_wdata   = '0;
    m_axil_wstrb   = '0;
    m_axil_wvalid  = 1'b0;
    m_axil_bready  = 1'b0;
    m_axil_araddr  = '0;
    m_axil_arprot  = '0;
    m_axil_arvalid = 1'b0;
    m_axil_rready  = 1'b0;
  end

  // Write protocol, run by the write engine below
  task automatic run_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, output longint bvalid_cyc);
    int mode;
    int gap;
    int ready_delay;
    int waited;
    bit aw_done;
    bit w_done;
    bit b_seen;
    logic [1:0] b_first;

    mode = (order == 3) ? $urandom_range(0, 2) : order;
    gap = (order == 3) ? $urandom_range(0, 2) : 0;
    ready_delay = ready_random ? $urandom_range(0, 4) : 0;
    aw_done = 0;
    w_done = 0;
    b_seen = 0;
    b_first = 2'b00;
    resp = RESP_ABORTED;
    bvalid_cyc = -1;
    waited = 0;

    // Present the first half
    m_axil_awaddr <= addr;
    m_axil_awprot <= 3'($urandom_range(0, 7));
    m_axil_wdata  <= data;
    m_axil_wstrb  <= strb;
    if (mode != 1) m_axil_awvalid <= 1'b1;
    if (mode != 0) m_axil_wvalid <= 1'b1;
    m_axil_bready <= !ready_random;

    forever begin
      @(posedge clk);
      waited++;

      // Give up on reset, the engine drops the handshakes
      if (!rst_n) begin
        $display("[%0d] axil: write %04h aborted by rst_n", cyc, addr);
        break;
      end

      // Retire the address and data handshakes
      if (m_axil_awvalid && m_axil_awready) begin
        aw_done = 1;
        m_axil_awvalid <= 1'b0;
      end
      if (m_axil_wvalid && m_axil_wready) begin
        w_done = 1;
        m_axil_wvalid <= 1'b0;
      end

      // Start the second half after an optional gap
      if (mode == 0 && aw_done && !w_done && !m_axil_wvalid) begin
        if (gap > 0) gap--;
        else m_axil_wvalid <= 1'b1;
      end
      if (mode == 1 && w_done && !aw_done && !m_axil_awvalid) begin
        if (gap > 0) gap--;
        else m_axil_awvalid <= 1'b1;
      end

      // Track the response
      if (m_axil_bvalid) begin
        if (!b_seen) begin
          b_seen = 1;
          bvalid_cyc = longint'(cyc);
          b_first = m_axil_bresp;
          if (!(aw_done && w_done))
            $error("[%0d] axil: BVALID before both AW and W were taken (addr %04h)", cyc, addr);
        end else if (m_axil_bresp !== b_first) begin
          $error("[%0d] axil: BRESP changed while BVALID was high", cyc);
        end
        if (m_axil_bready) begin
          resp = m_axil_bresp;
          break;
        end
        if (ready_delay > 0) ready_delay--;
        else m_axil_bready <= 1'b1;
      end else if (b_seen) begin
        $error("[%0d] axil: BVALID dropped before BREADY", cyc);
        b_seen = 0;
      end

      if (waited > timeout_cycles) begin
        $error("[%0d] axil: write %04h got no response in %0d cycles", cyc, addr, timeout_cycles);
        timeouts++;
        break;
      end
    end

    if (timeouts >= TIMEOUTS_FATAL) $fatal(1, "axil: %0d transfers without response", timeouts);
  endtask

  // Read protocol, run by the read engine below
  task automatic run_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output longint rvalid_cyc);
    int ready_delay;
    int waited;
    bit ar_done;
    bit r_seen;
    logic [33:0] r_first;

    ready_delay = ready_random ? $urandom_range(0, 4) : 0;
    ar_done = 0;
    r_seen = 0;
    r_first = '0;
    data = '0;
    resp = RESP_ABORTED;
    rvalid_cyc = -1;
    waited = 0;

    // Present the address
    m_axil_araddr  <= addr;
    m_axil_arprot  <= 3'($urandom_range(0, 7));
    m_axil_arvalid <= 1'b1;
    m_axil_rready  <= !ready_random;

    forever begin
      @(posedge clk);
      waited++;

      // Give up on reset, the engine drops the handshakes
      if (!rst_n) begin
        $display("[%0d] axil: read %04h aborted by rst_n", cyc, addr);
        break;
      end

      // Retire the address handshake
      if (m_axil_arvalid && m_axil_arready) begin
        ar_done = 1;
        m_axil_arvalid <= 1'b0;
      end

      // Track the response
      if (m_axil_rvalid) begin
        if (!r_seen) begin
          r_seen = 1;
          rvalid_cyc = longint'(cyc);
          r_first = {m_axil_rresp, m_axil_rdata};
          if (!ar_done) $error("[%0d] axil: RVALID before AR was taken (addr %04h)", cyc, addr);
        end else if ({m_axil_rresp, m_axil_rdata} !== r_first) begin
          $error("[%0d] axil: RDATA or RRESP changed while RVALID was high", cyc);
        end
        if (m_axil_rready) begin
          data = m_axil_rdata;
          resp = m_axil_rresp;
          break;
        end
        if (ready_delay > 0) ready_delay--;
        else m_axil_rready <= 1'b1;
      end else if (r_seen) begin
        $error("[%0d] axil: RVALID dropped before RREADY", cyc);
        r_seen = 0;
      end

      if (waited > timeout_cycles) begin
        $error("[%0d] axil: read %04h got no response in %0d cycles", cyc, addr, timeout_cycles);
        timeouts++;
        break;
      end
    end

    if (timeouts >= TIMEOUTS_FATAL) $fatal(1, "axil: %0d transfers without response", timeouts);
  endtask

  // Engines
  //
  // A transfer leaves its handshakes as they are, and the idle engine clears them at the next
  // falling edge. A back-to-back request then makes the only nonblocking assignment to them in
  // its time step, which Verilator 5.052 needs: it lets an earlier one of a resumed process win.
  // The slave sees the same values at every rising edge as with a clear at the last handshake.
  initial begin
    forever begin
      while (!write_pending) begin
        @(negedge clk or posedge write_pending);
        if (!write_pending) begin
          if (m_axil_awvalid) m_axil_awvalid <= 1'b0;
          if (m_axil_wvalid) m_axil_wvalid <= 1'b0;
          if (m_axil_bready) m_axil_bready <= 1'b0;
        end
      end
      run_write(write_addr, write_data, write_strb, write_resp, write_cyc);
      write_pending = 0;
    end
  end

  initial begin
    forever begin
      while (!read_pending) begin
        @(negedge clk or posedge read_pending);
        if (!read_pending) begin
          if (m_axil_arvalid) m_axil_arvalid <= 1'b0;
          if (m_axil_rready) m_axil_rready <= 1'b0;
        end
      end
      run_read(read_addr, read_data, read_resp, read_cyc);
      read_pending = 0;
    end
  end

  // Write one word, return the response and the cycle BVALID rose
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, output longint bvalid_cyc);
    while (write_busy) @(posedge clk);
    write_busy = 1;
    write_addr = addr;
    write_data = data;
    write_strb = strb;
    write_pending = 1;
    wait (!write_pending);
    resp = write_resp;
    bvalid_cyc = write_cyc;
    write_busy = 0;
  endtask

  // Read one word, return data, response and the cycle RVALID rose
  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output longint rvalid_cyc);
    while (read_busy) @(posedge clk);
    read_busy = 1;
    read_addr = addr;
    read_pending = 1;
    wait (!read_pending);
    data = read_data;
    resp = read_resp;
    rvalid_cyc = read_cyc;
    read_busy = 0;
  endtask

endmodule
