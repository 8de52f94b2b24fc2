// Interrupt and action register checks

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_irq_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`LSBF_IRQ_W-1:0] hw_events,
    input logic                   stat_we,
    input logic                   force_we,
    input logic [`LSBF_IRQ_W-1:0] wdata,
    input logic [`LSBF_IRQ_W-1:0] wmask,
    input logic [`LSBF_IRQ_W-1:0] int_stat,
    input logic [`LSBF_IRQ_W-1:0] int_stat_en,
    input logic [`LSBF_IRQ_W-1:0] int_sig_en,
    input logic                   irq
);

  localparam int W = `LSBF_IRQ_W;

  // Events that pulse in their own event cycle reach the status one cycle late
  localparam logic [W-1:0] SAME_CYCLE = (W'(1) << `LSBF_IRQ_TS_LOADED) |
      (W'(1) << `LSBF_IRQ_WEAK_TRAIN) | (W'(1) << `LSBF_IRQ_FALLBACK) |
      (W'(1) << `LSBF_IRQ_WEIGHTS_READY);

  logic [W-1:0] late_events;

  always_ff @(posedge clk) begin
    if (!rst_n) late_events <= '0;
    else late_events <= hw_events & SAME_CYCLE;
  end

  // Model the sets and clears of this cycle
  wire [W-1:0] clear = stat_we ? (wdata & wmask) : '0;
  wire [W-1:0] forced = force_we ? (wdata & wmask) : '0;
  wire [W-1:0] set = ((hw_events & ~SAME_CYCLE) | late_events | forced) & int_stat_en;

  default clocking cb @(posedge clk);
  endclocking

  // The disable term reads rst_n after the edge, so the last low cycle is
  // still checked. A property that spans two cycles skips the first cycle of
  // a reset, whose registers still hold their values from before it, so a
  // reset of one cycle is not compared across. The last cycle of a longer
  // reset holds reset values and is checked.
  default disable iff (!rst_n);

  // Register the OR of enabled status bits
  a_irq_or :
  assert property ((rst_n || !$past(rst_n)) |=> irq == $past(|(int_stat & int_sig_en)));

  // Clear a status bit only by a 1 written to INT_STAT
  a_clear_by_w1c :
  assert property ((rst_n || !$past(rst_n)) |=> ($past(int_stat) & ~int_stat & ~$past(clear)) == '0);

  // Set a status bit only by an enabled event or force
  a_set_by_event :
  assert property ((rst_n || !$past(rst_n)) |=> (int_stat & ~$past(int_stat) & ~$past(set)) == '0);

  // Let a set win over a clear in the same cycle
  a_set_wins :
  assert property ((rst_n || !$past(rst_n)) |=> ($past(set) & ~int_stat) == '0);

  // Cover a set meeting a clear of the same bit
  c_set_meets_clear :
  cover property ((set & clear) != '0);

endmodule

// The action register checks share this file with the interrupt checks
/* verilator lint_off DECLFILENAME */
module lsbf_regs_sva (
    input logic clk,
    input logic rst_n,
    input logic reg_req,
    input logic reg_we,
    input logic reg_ack,
    input logic [`LSBF_ADDR_W-1:0] reg_addr,
    input logic [`LSBF_DATA_W-1:0] reg_wdata,
    input logic [3:0] reg_wstrb,
    input logic rx_rst,
    input logic tx_rst,
    input logic ctl_rst,
    input logic ctl_rst_start,
    input logic cnt_clr,
    input logic load_arm,
    input logic load_done,
    input logic sw_req_valid,
    input logic sw_req_ready,
    input logic [133:0] sw_req_payload,
    input logic sw_req_epoch,
    input logic epoch_reg,
    input logic ctrl_auto,
    input logic treq_auto,
    input logic rsp_valid,
    input logic [1:0] rsp_src,
    input logic coef_rd_en,
    input logic coef_rd_valid
);

  localparam int RST_LEN = `LSBF_RST_LEN;

  localparam logic [`LSBF_ADDR_W-1:0] RESET_ADDR = `LSBF_REG_RESET;

  wire write_done = reg_req && reg_we && reg_ack;

  // Decode the bits that a RESET write sets
  wire reset_write = write_done && reg_addr[`LSBF_ADDR_W-1:2] == RESET_ADDR[`LSBF_ADDR_W-1:2];
  wire [2:0] reset_set = reset_write ? reg_wdata[2:0] & {3{reg_wstrb[0]}} : 3'b000;

  // Count how long each soft reset has been high
  int rx_run;
  int tx_run;
  int ctl_run;
  int rx_age;
  int tx_age;
  int ctl_age;

  // Count again from a write in the first cycle after a reset
  // The run bit stays high into the second reset, so only that write tells
  // it apart from a reset that runs too long.
  wire rx_restart = rx_rst && rx_run == RST_LEN && reset_set[`LSBF_RESET_RX];
  wire tx_restart = tx_rst && tx_run == RST_LEN && reset_set[`LSBF_RESET_TX];
  wire ctl_restart = ctl_rst && ctl_run == RST_LEN && reset_set[`LSBF_RESET_CTL];

  assign rx_age  = rx_restart ? 0 : rx_run;
  assign tx_age  = tx_restart ? 0 : tx_run;
  assign ctl_age = ctl_restart ? 0 : ctl_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_run  <= 0;
      tx_run  <= 0;
      ctl_run <= 0;
    end else begin
      rx_run  <= rx_rst ? rx_age + 1 : 0;
      tx_run  <= tx_rst ? tx_age + 1 : 0;
      ctl_run <= ctl_rst ? ctl_age + 1 : 0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Gate every look back or ahead on sampled rst_n, as in the interrupt checks
  default disable iff (!rst_n);

  // Acknowledge only a pending request
  a_ack_needs_req :
  assert property (reg_ack |-> reg_req);

  // Clear every soft reset after exactly RST_LEN cycles
  a_rx_len :
  assert property (rx_rst |-> rx_age < RST_LEN);
  a_tx_len :
  assert property (tx_rst |-> tx_age < RST_LEN);
  a_ctl_len :
  assert property (ctl_rst |-> ctl_age < RST_LEN);
  a_rx_end :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $fell(rx_rst) |-> $past(rx_age) == RST_LEN - 1);
  a_tx_end :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $fell(tx_rst) |-> $past(tx_age) == RST_LEN - 1);
  a_ctl_end :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $fell(ctl_rst) |-> $past(ctl_age) == RST_LEN - 1);

  // Start a soft reset only in the acknowledge cycle of a write
  a_rx_start :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $rose(rx_rst) |-> write_done);
  a_tx_start :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $rose(tx_rst) |-> write_done);
  a_ctl_start :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $rose(ctl_rst) |-> write_done && ctl_rst_start);
  a_ctl_restart :
  assert property (ctl_restart |-> ctl_rst_start);
  a_ctl_first :
  assert property (ctl_rst_start |-> ctl_rst && ctl_age == 0);

  // Pulse the counter clear in the cycle before a write acknowledges
  a_cnt_clr :
  assert property ((rst_n || !$past(rst_n)) && cnt_clr |=> write_done);

  // Drop the timestamp arm at the load that consumed it
  a_arm_clear :
  assert property ((rst_n || !$past(rst_n)) && load_arm && load_done |=> !load_arm);
  a_arm_set :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $rose(load_arm) |-> write_done);

  // Hold the software command until taken, inside its write
  a_push_hold :
  assert property ((rst_n || !$past(rst_n)) && sw_req_valid && !sw_req_ready |=>
      sw_req_valid && $stable(sw_req_payload));
  a_push_in_write :
  assert property (sw_req_valid |-> reg_req && reg_we && !reg_ack);
  a_push_one :
  assert property ((rst_n || !$past(rst_n)) && sw_req_valid && sw_req_ready |=>
      !sw_req_valid && (rsp_valid && rsp_src == `LSBF_SRC_SW));

  // Stamp a push with the epoch of the cycle it is first presented in
  a_push_epoch :
  assert property (($past(rst_n) || !$past(rst_n, 2)) && $rose(sw_req_valid) |-> sw_req_epoch == $past(epoch_reg));

  // Keep the training select equal to CTRL.AUTO
  a_treq_auto :
  assert property (treq_auto == ctrl_auto);

  // Expect coefficient data two cycles after the read strobe
  a_coef_latency :
  assert property ((rst_n || !$past(rst_n)) && coef_rd_en ##1 (rst_n || !$past(rst_n)) |=> coef_rd_valid);

endmodule
/* verilator lint_on DECLFILENAME */

bind lsbf_irq lsbf_irq_sva u_irq_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .hw_events  (hw_events),
    .stat_we    (stat_we),
    .force_we   (force_we),
    .wdata      (wdata),
    .wmask      (wmask),
    .int_stat   (int_stat),
    .int_stat_en(int_stat_en),
    .int_sig_en (int_sig_en),
    .irq        (irq)
);

bind lsbf_regs lsbf_regs_sva u_regs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_req       (reg_req),
    .reg_we        (reg_we),
    .reg_ack       (reg_ack),
    .reg_addr      (reg_addr),
    .reg_wdata     (reg_wdata),
    .reg_wstrb     (reg_wstrb),
    .rx_rst        (rx_rst),
    .tx_rst        (tx_rst),
    .ctl_rst       (ctl_rst),
    .ctl_rst_start (ctl_rst_start),
    .cnt_clr       (cnt_clr),
    .load_arm      (load_arm),
    .load_done     (load_done),
    .sw_req_valid  (sw_req_valid),
    .sw_req_ready  (sw_req_ready),
    .sw_req_payload({
      sw_req_epoch, sw_req_kind, sw_req_beam, sw_req_imm, sw_req_ts, sw_req_arg0, sw_req_arg1
    }),
    .sw_req_epoch  (sw_req_epoch),
    .epoch_reg     (epoch_reg),
    .ctrl_auto     (ctrl_auto),
    .treq_auto     (treq_auto),
    .rsp_valid     (rsp_valid),
    .rsp_src       (rsp_src),
    .coef_rd_en    (coef_rd_en),
    .coef_rd_valid (coef_rd_valid)
);
