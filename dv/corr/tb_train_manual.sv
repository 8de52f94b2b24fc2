// Manual window timer testbench

`include "lsbf_defs.vh"

module tb_train_manual;

  localparam N_BEAM = 4;

  logic clk = 0;
  logic rst_n = 0;
  logic ctl_rst = 0;
  logic ctrl_auto = 0;
  logic [N_BEAM-1:0] cfg_train_en = 0;
  logic [32*N_BEAM-1:0] cfg_train_offset = 0;
  logic [2*N_BEAM-1:0] train_slot = 0;
  logic frame_boundary = 0;
  logic [63:0] frame_last = 0;
  logic treq_ready = 1;
  wire treq_valid;
  wire [1:0] treq_beam;
  wire [63:0] treq_start;
  wire [1:0] treq_slot;
  wire treq_lag_set;
  wire [3:0] treq_lag;
  int now = 0;
  int errors = 0;
  int seen[$];
  int none[$];
  int beams[$];
  int now_at_boundary = 0;
  logic [63:0] frame_last_seen;

  typedef struct {
    int cycle;
    logic [1:0] beam;
    logic [63:0] start;
    logic [1:0] slot;
  } request_t;

  logic [N_BEAM-1:0] replace_en = 0;
  request_t taken[N_BEAM][$];

  always #1 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  lsbf_train_manual #(
      .N_BEAM(N_BEAM)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rst         (ctl_rst),
      .ctrl_auto       (ctrl_auto),
      .cfg_train_en    (cfg_train_en),
      .cfg_train_offset(cfg_train_offset),
      .train_slot      (train_slot),
      .frame_boundary  (frame_boundary),
      .frame_last      (frame_last),
      .treq_valid      (treq_valid),
      .treq_ready      (treq_ready),
      .treq_beam       (treq_beam),
      .treq_start      (treq_start),
      .treq_slot       (treq_slot),
      .treq_lag_set    (treq_lag_set),
      .treq_lag        (treq_lag)
  );

  // Build one timer of each size for the replacement cases
  for (genvar size = 1; size <= N_BEAM; size++) begin : g_size
    wire valid;
    wire [1:0] beam;
    wire [63:0] start;
    wire [1:0] slot;
    wire lag_set;
    wire [3:0] lag;

    lsbf_train_manual #(
        .N_BEAM(size)
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctl_rst         (ctl_rst),
        .ctrl_auto       (ctrl_auto),
        .cfg_train_en    (replace_en[size-1:0]),
        .cfg_train_offset(cfg_train_offset[32*size-1:0]),
        .train_slot      (train_slot[2*size-1:0]),
        .frame_boundary  (frame_boundary),
        .frame_last      (frame_last),
        .treq_valid      (valid),
        .treq_ready      (treq_ready),
        .treq_beam       (beam),
        .treq_start      (start),
        .treq_slot       (slot),
        .treq_lag_set    (lag_set),
        .treq_lag        (lag)
    );

    always @(posedge clk) begin
      if (rst_n && valid && treq_ready) begin
        request_t request;
        request.cycle = now;
        request.beam  = beam;
        request.start = start;
        request.slot  = slot;
        taken[size-1].push_back(request);
      end
    end
  end

  // Record every request taken
  always @(posedge clk) begin
    if (rst_n && treq_valid && treq_ready) begin
      $display("tb_train_manual: request beam %0d start %0d slot %0d at %0d", treq_beam,
               treq_start, treq_slot, now);
      seen.push_back(now);
      if (treq_start != frame_last_seen + 64'(cfg_train_offset[treq_beam*32+:32])) begin
        errors++;
        $error("start %0d, expected %0d", treq_start,
               frame_last_seen + cfg_train_offset[treq_beam*32+:32]);
      end
      if (treq_slot != train_slot[treq_beam*2+:2]) begin
        errors++;
        $error("slot %0d for beam %0d", treq_slot, treq_beam);
      end
      if (treq_lag_set) begin
        errors++;
        $error("manual request loads a lag");
      end
      beams.push_back(treq_beam);
    end
  end

  task automatic boundary(input logic [63:0] value);
    @(negedge clk);
    frame_boundary = 1;
    frame_last = value;
    frame_last_seen = value;
    @(negedge clk);
    frame_boundary = 0;
  endtask

  task automatic expect_beams(input string what, input int want[$]);
    if (beams != want) begin
      errors++;
      $error("%s: beams %p, expected %p", what, beams, want);
    end else begin
      $display("tb_train_manual: %s passed", what);
    end
    beams = {};
    seen  = {};
  endtask

  // Predict the requests with ready held high
  // The requests of a boundary follow two cycles after it is noted, one a cycle. Those not yet
  // presented when the next boundary is noted are replaced by the new ones.
  function automatic void predict(input int size, input int noted[$], input logic [63:0] last[$],
                                  ref request_t want[$]);
    want = {};
    foreach (noted[k]) begin
      for (int b = 0; b < size; b++) begin
        request_t request;
        request.cycle = noted[k] + 2 + b;
        if (k + 1 < noted.size() && request.cycle > noted[k+1]) break;
        request.beam  = 2'(b);
        request.start = last[k] + 64'(cfg_train_offset[b*32+:32]);
        request.slot  = train_slot[b*2+:2];
        want.push_back(request);
      end
    end
  endfunction

  // Drive boundaries at the given cycles from the first one and compare every size
  task automatic replace_case(input int at[$], input logic [63:0] first);
    int noted[$];
    logic [63:0] last[$];
    request_t want[$];
    string what;

    what = "boundaries at B1";
    foreach (at[k]) if (k > 0) what = {what, $sformatf(", B1 + %0d", at[k])};
    foreach (taken[n]) taken[n] = {};
    for (int cycle = 0; cycle <= at[at.size()-1]; cycle++) begin
      @(negedge clk);
      frame_boundary = cycle inside {at};
      frame_last = first + 64'(cycle);
      if (frame_boundary) begin
        noted.push_back(now);
        last.push_back(frame_last);
      end
    end
    @(negedge clk);
    frame_boundary = 0;
    repeat (12) @(negedge clk);

    for (int size = 1; size <= N_BEAM; size++) begin
      int mismatches = 0;
      predict(size, noted, last, want);
      for (int k = 0; k < want.size() || k < taken[size-1].size(); k++) begin
        if (k >= taken[size-1].size()) begin
          mismatches++;
          $error("%s, N_BEAM %0d: missing beam %0d start %0d at %0d", what, size, want[k].beam,
                 want[k].start, want[k].cycle);
        end else if (k >= want.size()) begin
          mismatches++;
          $error("%s, N_BEAM %0d: extra beam %0d start %0d at %0d", what, size,
                 taken[size-1][k].beam, taken[size-1][k].start, taken[size-1][k].cycle);
        end else if (taken[size-1][k] != want[k]) begin
          mismatches++;
          $error("%s, N_BEAM %0d: beam %0d start %0d slot %0d at %0d, expected %0d %0d %0d at %0d",
                 what, size, taken[size-1][k].beam, taken[size-1][k].start, taken[size-1][k].slot,
                 taken[size-1][k].cycle, want[k].beam, want[k].start, want[k].slot, want[k].cycle);
        end
      end
      errors += mismatches;
      if (mismatches == 0)
        $display("tb_train_manual: %s, N_BEAM %0d passed (%0d requests)", what, size, want.size());
    end
  endtask

  initial begin
    int first;
    $display("tb_train_manual: start");
    cfg_train_offset = {32'd40, 32'd30, 32'd20, 32'd10};
    train_slot = {2'd0, 2'd1, 2'd2, 2'd3};
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Beams 0, 2 and 3 enabled: one request each, lowest first, one a cycle
    cfg_train_en = 4'b1101;
    boundary(64'd1000);
    first = now;
    repeat (10) @(negedge clk);
    expect_beams("enabled beams in order", '{0, 2, 3});

    // Ready held low keeps the request waiting
    treq_ready = 0;
    boundary(64'd2000);
    repeat (8) @(negedge clk);
    if (seen.size() != 0 || !treq_valid || treq_beam != 0) begin
      errors++;
      $error("request not held while ready is low");
    end
    treq_ready = 1;
    repeat (10) @(negedge clk);
    expect_beams("requests wait for ready", '{0, 2, 3});

    // Automatic mode and the control-plane reset drop waiting requests
    boundary(64'd3000);
    ctrl_auto = 1;
    repeat (10) @(negedge clk);
    ctrl_auto = 0;
    expect_beams("automatic mode drops", none);
    boundary(64'd4000);
    ctl_rst = 1;
    repeat (10) @(negedge clk);
    ctl_rst = 0;
    expect_beams("control-plane reset drops", none);
    boundary(64'd5000);
    repeat (10) @(negedge clk);
    expect_beams("requests after the reset", '{0, 2, 3});

    // A boundary in the last cycle of automatic mode or of the reset notes nothing
    ctrl_auto = 1;
    repeat (3) @(negedge clk);
    boundary(64'd6000);
    ctrl_auto = 0;
    repeat (10) @(negedge clk);
    expect_beams("boundary in automatic mode", none);
    ctl_rst = 1;
    repeat (3) @(negedge clk);
    boundary(64'd7000);
    ctl_rst = 0;
    repeat (10) @(negedge clk);
    expect_beams("boundary in the control-plane reset", none);
    boundary(64'd8000);
    repeat (10) @(negedge clk);
    expect_beams("requests after automatic mode and the reset", '{0, 2, 3});

    // A boundary replaces the requests of the last one that are still waiting
    cfg_train_en = 0;
    replace_en = '1;
    for (int gap = 1; gap <= 5; gap++) replace_case('{0, gap}, {32'(gap), 32'hFFFF_FFE0});
    replace_case('{0, 1, 2}, 64'h7_FFFF_FFF0);
    replace_case('{0, 2, 5}, 64'h8_FFFF_FFF0);

    if (errors != 0) $error("tb_train_manual: %0d errors", errors);
    else $display("tb_train_manual: PASS");
    $finish;
  end

  // Present the first request three cycles after the boundary cycle
  initial begin
    @(posedge rst_n);
    @(posedge frame_boundary);
    wait (seen.size() > 0);
    if (seen[0] != now_at_boundary + 3) begin
      errors++;
      $error("first request at %0d, boundary at %0d", seen[0], now_at_boundary);
    end
  end

  always @(posedge clk) if (frame_boundary && now_at_boundary == 0) now_at_boundary = now - 1;

endmodule
