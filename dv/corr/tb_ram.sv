// RAM wrapper testbench

module tb_ram_sp_case #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam ADDR_W = $clog2(DEPTH);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid;

  lsbf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  initial begin
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    done = 0;
    errors = 0;
    expect_valid = 0;
    wait (start);

    // Fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1;
      we = 1;
      addr = ADDR_W'(a);
      wdata = random_word();
      shadow[a] = wdata;
    end

    // Mix reads, writes and idle cycles
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expected) begin
        errors++;
        if (errors < 5) $error("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      en = ($urandom_range(3) != 0);
      we = en && ($urandom_range(2) == 0);
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      if (en && we) shadow[addr] = wdata;
      if (en && !we) begin
        expected = shadow[addr];
        expect_valid = 1;
      end
    end
    @(negedge clk);
    en = 0;
    $display("tb_ram: sp %0dx%0d done, %0d errors", DEPTH, WIDTH, errors);
    done = 1;
  end

endmodule

module tb_ram_1r1w_case #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam ADDR_W = $clog2(DEPTH);

  logic wr_en;
  logic rd_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid;

  lsbf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  initial begin
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    done = 0;
    errors = 0;
    expect_valid = 0;
    wait (start);

    // Fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en = 1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      shadow[a] = wr_data;
    end

    // Read and write at random, the same address now and then
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (expect_valid && rd_data !== expected) begin
        errors++;
        if (errors < 5)
          $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
      wr_en   = ($urandom_range(1) == 0);
      rd_en   = ($urandom_range(3) != 0);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_addr = ($urandom_range(7) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      if (rd_en) begin
        expected = shadow[rd_addr];
        expect_valid = 1;
      end
      if (wr_en) shadow[wr_addr] = wr_data;
    end
    @(negedge clk);
    wr_en = 0;
    rd_en = 0;
    $display("tb_ram: 1r1w %0dx%0d done, %0d errors", DEPTH, WIDTH, errors);
    done = 1;
  end

endmodule

module tb_ram;

  logic clk = 0;
  logic start = 0;
  logic [10:0] done;
  int errors[11];

  always #1 clk = ~clk;

  // Register arrays, one and several macros wide and deep
  tb_ram_sp_case #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_sp0 (
      .clk(clk),
      .start(start),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_ram_sp_case #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_sp1 (
      .clk(clk),
      .start(start),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_sp2 (
      .clk(clk),
      .start(start),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_sp3 (
      .clk(clk),
      .start(start),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_ram_sp_case #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_sp4 (
      .clk(clk),
      .start(start),
      .done(done[4]),
      .errors(errors[4])
  );
  tb_ram_sp_case #(
      .DEPTH(4100),
      .WIDTH(40)
  ) u_sp5 (
      .clk(clk),
      .start(start),
      .done(done[5]),
      .errors(errors[5])
  );
  tb_ram_sp_case #(
      .DEPTH(100),
      .WIDTH(70)
  ) u_sp6 (
      .clk(clk),
      .start(start),
      .done(done[6]),
      .errors(errors[6])
  );
  tb_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(24)
  ) u_rf0 (
      .clk(clk),
      .start(start),
      .done(done[7]),
      .errors(errors[7])
  );
  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_rf1 (
      .clk(clk),
      .start(start),
      .done(done[8]),
      .errors(errors[8])
  );
  tb_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(96)
  ) u_rf2 (
      .clk(clk),
      .start(start),
      .done(done[9]),
      .errors(errors[9])
  );
  tb_ram_1r1w_case #(
      .DEPTH(300),
      .WIDTH(64)
  ) u_rf3 (
      .clk(clk),
      .start(start),
      .done(done[10]),
      .errors(errors[10])
  );

  initial begin
    int total;
    $display("tb_ram: start");
    repeat (2) @(posedge clk);
    start = 1;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $error("tb_ram: %0d mismatches", total);
    else $display("tb_ram: PASS");
    $finish;
  end

  initial begin
    #400000;
    $error("tb_ram: time-out");
    $finish;
  end

endmodule
