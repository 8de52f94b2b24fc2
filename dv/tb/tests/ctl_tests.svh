// Landshut-BF control-plane tests

// Global registers
localparam logic [15:0] CTL_REG_ID = 16'h0000;
localparam logic [15:0] CTL_REG_VERSION = 16'h0004;
localparam logic [15:0] CTL_REG_CAP0 = 16'h0008;
localparam logic [15:0] CTL_REG_CAP1 = 16'h000C;
localparam logic [15:0] CTL_REG_CTRL = 16'h0010;
localparam logic [15:0] CTL_REG_RESET = 16'h0014;
localparam logic [15:0] CTL_REG_CMD = 16'h0018;
localparam logic [15:0] CTL_REG_INT_STAT = 16'h0020;
localparam logic [15:0] CTL_REG_INT_STAT_EN = 16'h0024;
localparam logic [15:0] CTL_REG_INT_SIG_EN = 16'h0028;
localparam logic [15:0] CTL_REG_INT_FORCE = 16'h002C;
localparam logic [15:0] CTL_REG_TS_NOW_LO = 16'h0030;
localparam logic [15:0] CTL_REG_TS_NOW_HI = 16'h0034;
localparam logic [15:0] CTL_REG_TS_LOAD_LO = 16'h0038;
localparam logic [15:0] CTL_REG_TS_LOAD_HI = 16'h003C;
localparam logic [15:0] CTL_REG_FRAME_LEN = 16'h0040;
localparam logic [15:0] CTL_REG_FRAME_NEXT_LO = 16'h0044;
localparam logic [15:0] CTL_REG_FRAME_NEXT_HI = 16'h0048;
localparam logic [15:0] CTL_REG_ELEM_EN = 16'h004C;
localparam logic [15:0] CTL_REG_CMD_TS_LO = 16'h0050;
localparam logic [15:0] CTL_REG_CMD_TS_HI = 16'h0054;
localparam logic [15:0] CTL_REG_CMD_ARG0 = 16'h0058;
localparam logic [15:0] CTL_REG_CMD_ARG1 = 16'h005C;
localparam logic [15:0] CTL_REG_CMD_CTRL = 16'h0060;
localparam logic [15:0] CTL_REG_CMD_PUSH = 16'h0064;
localparam logic [15:0] CTL_REG_SEQ_STATUS = 16'h0068;
localparam logic [15:0] CTL_REG_LATE_TS_LO = 16'h006C;
localparam logic [15:0] CTL_REG_LATE_TS_HI = 16'h0070;
localparam logic [15:0] CTL_REG_LATE_CMD = 16'h0074;
localparam logic [15:0] CTL_REG_LAST_INS_NOW_LO = 16'h0078;
localparam logic [15:0] CTL_REG_LAST_INS_NOW_HI = 16'h007C;
localparam logic [15:0] CTL_REG_LAST_INS_T_LO = 16'h0080;
localparam logic [15:0] CTL_REG_LAST_INS_T_HI = 16'h0084;
localparam logic [15:0] CTL_REG_CANCEL_CNT = 16'h0088;
localparam logic [15:0] CTL_REG_SHADOW_CTRL = 16'h008C;
localparam logic [15:0] CTL_REG_SHADOW_STATE = 16'h0090;
localparam logic [15:0] CTL_REG_BEAM_MAP = 16'h0094;
localparam logic [15:0] CTL_REG_TRAIN_SPACING = 16'h0098;
localparam logic [15:0] CTL_REG_LOAD = 16'h009C;
localparam logic [15:0] CTL_REG_Q_THRESH = 16'h00A0;
localparam logic [15:0] CTL_REG_PEAK_THRESH = 16'h00A4;
localparam logic [15:0] CTL_REG_TX_LEVEL = 16'h00A8;
localparam logic [15:0] CTL_REG_FS_REF = 16'h00AC;
localparam logic [15:0] CTL_REG_NAV_CTRL = 16'h00C0;
localparam logic [15:0] CTL_REG_COAST_AGE = 16'h00C4;
localparam logic [15:0] CTL_REG_MAX_AGE = 16'h00C8;
localparam logic [15:0] CTL_REG_SAMPLE_RATE = 16'h00CC;
localparam logic [15:0] CTL_REG_NAV_STATUS = 16'h00D0;
localparam logic [15:0] CTL_REG_PRED_POS = 16'h00D4;
localparam logic [15:0] CTL_REG_PRED_VEL = 16'h00D8;
localparam logic [15:0] CTL_REG_PRED_TS = 16'h00DC;
localparam logic [15:0] CTL_REG_HO_CTRL = 16'h00E0;
localparam logic [15:0] CTL_REG_HO_CFG = 16'h00E4;
localparam logic [15:0] CTL_REG_HO_MARGIN = 16'h00E8;
localparam logic [15:0] CTL_REG_TRK_GAIN = 16'h00EC;
localparam logic [15:0] CTL_REG_TRK_CFG = 16'h00F0;
localparam logic [15:0] CTL_REG_TRK_ACQ = 16'h00F4;
localparam logic [15:0] CTL_REG_HO_STATUS = 16'h00F8;
localparam logic [15:0] CTL_REG_TRK_STATUS = 16'h00FC;

// Per-beam registers, from 0x100 + 0x40 b
localparam logic [15:0] CTL_BEAM_WINDOW = 16'h0100;
localparam logic [15:0] CTL_BEAM_NCO_FREQ = 16'h00;
localparam logic [15:0] CTL_BEAM_NCO_RATE = 16'h04;
localparam logic [15:0] CTL_BEAM_NCO_PHASE = 16'h08;
localparam logic [15:0] CTL_BEAM_CFG = 16'h0C;
localparam logic [15:0] CTL_BEAM_SHIFT0 = 16'h10;
localparam logic [15:0] CTL_BEAM_SHIFT1 = 16'h14;
localparam logic [15:0] CTL_BEAM_OUT_SAT_CNT = 16'h18;
localparam logic [15:0] CTL_BEAM_TRAIN_OFFSET = 16'h1C;
localparam logic [15:0] CTL_BEAM_TRAIN_CFG = 16'h20;
localparam logic [15:0] CTL_BEAM_DIR = 16'h24;
localparam logic [15:0] CTL_BEAM_CARRIER = 16'h28;
localparam logic [15:0] CTL_BEAM_TRAIN_CTRL = 16'h2C;
localparam logic [15:0] CTL_BEAM_TRAIN_STAT = 16'h30;
localparam logic [15:0] CTL_BEAM_RESID_FREQ = 16'h34;
localparam logic [15:0] CTL_BEAM_PHI_MEAS = 16'h38;
localparam logic [15:0] CTL_BEAM_THETA_REF = 16'h3C;

// Per-element registers, from 0x800 + 0x40 e
localparam logic [15:0] CTL_ELEM_WINDOW = 16'h0800;
localparam logic [15:0] CTL_ELEM_DC = 16'h00;
localparam logic [15:0] CTL_ELEM_GAIN_I = 16'h04;
localparam logic [15:0] CTL_ELEM_GAIN_Q = 16'h08;
localparam logic [15:0] CTL_ELEM_SKEW = 16'h0C;
localparam logic [15:0] CTL_ELEM_FS_CNT = 16'h10;
localparam logic [15:0] CTL_ELEM_SAT_CNT = 16'h14;
localparam logic [15:0] CTL_ELEM_MISS_CNT = 16'h18;
localparam logic [15:0] CTL_ELEM_TX_CAL_I = 16'h1C;
localparam logic [15:0] CTL_ELEM_TX_CAL_Q = 16'h20;
localparam logic [15:0] CTL_ELEM_POS = 16'h24;
localparam logic [15:0] CTL_ELEM_LAST = 16'h24;

// Other windows
localparam logic [15:0] CTL_MAST_WINDOW = 16'h1000;
localparam logic [15:0] CTL_TRAIN_WINDOW = 16'h2000;
localparam logic [15:0] CTL_CHAN_WINDOW = 16'h3000;
localparam logic [15:0] CTL_WEIGHT_WINDOW = 16'h3400;
localparam logic [15:0] CTL_COEF_WINDOW = 16'h4000;
localparam logic [15:0] CTL_SNAP_WINDOW = 16'h8000;

// Timing of the interface specification
localparam int CTL_A = 16;
localparam int CTL_D_MIN = 20;
localparam int CTL_D_LOAD = 17;
localparam int CTL_L_RX = 28;
localparam int CTL_L_TX = 25;
localparam int CTL_RST_LEN = 16;
localparam int CTL_GUARD_LEN = 64;
localparam int CTL_QUEUE_DEPTH = 16;
localparam int CTL_JUDGE_BEFORE_B = 2;

// Codes
localparam logic [31:0] CTL_ID_VALUE = 32'h4C53_4246;
localparam logic [31:0] CTL_VERSION_VALUE = 32'h0001_0000;
localparam logic [31:0] CTL_SHIFT_RESET = 32'h0080_0700;
localparam logic [31:0] CTL_SHIFT_FIELDS = 32'h00FF_1F1F;
localparam logic [31:0] CTL_TRAIN_CFG_RESET = 32'h0004_0100;
localparam logic [31:0] CTL_TRAIN_CFG_FIELDS = 32'h03FF_F1FF;
localparam logic [1:0] CTL_OKAY = 2'b00;
localparam logic [1:0] CTL_SLVERR = 2'b10;
localparam int CTL_KIND_SWAP = 0;
localparam int CTL_KIND_NCO = 1;
localparam int CTL_KIND_MAP = 2;
localparam int CTL_KIND_RESERVED = 3;
localparam int CTL_REASON_NONE = 0;
localparam int CTL_REASON_LATE = 1;
localparam int CTL_REASON_FULL = 2;
localparam int CTL_REASON_SWAP = 3;
localparam int CTL_REASON_INVALID = 4;
localparam int CTL_FREE = 0;
localparam int CTL_READY = 1;
localparam int CTL_QUEUED = 2;
localparam int CTL_GUARD = 3;

// Interrupt status bits
localparam int CTL_IRQ_LATE = 0;
localparam int CTL_IRQ_QFULL = 1;
localparam int CTL_IRQ_CANCEL = 2;
localparam int CTL_IRQ_SWAP_REFUSED = 3;
localparam int CTL_IRQ_CMD_INVALID = 4;
localparam int CTL_IRQ_TS_LOADED = 5;
localparam int CTL_IRQ_TX_UNDERFLOW = 7;
localparam int CTL_IRQ_SWAP_DONE = 20;
localparam int CTL_IRQ_BITS = 21;
localparam logic [31:0] CTL_IRQ_ALL = 32'h001F_FFFF;

// Sequencer events, so status checks can skip receive saturation
localparam logic [31:0] CTL_IRQ_SEQ = 32'h0010_003F;

localparam logic [31:0] CTL_BEAMS = 32'((1 << N_BEAM) - 1);
localparam logic [31:0] CTL_ELEMS = (N_ELEM == 32) ? 32'hFFFF_FFFF : 32'((64'd1 << N_ELEM) - 1);

// Register access types
localparam int CTL_RO = 0;
localparam int CTL_RW = 1;
localparam int CTL_RW1C = 2;
localparam int CTL_RWAC = 3;
localparam int CTL_HWINIT = 4;
localparam int CTL_SHADOW_RW = 5;

typedef struct {
  logic [15:0] addr;
  int access;
  logic [31:0] reset;
  logic [31:0] fixed;
  logic [31:0] field;
  string name;
} ctl_reg_t;

// Bench copy of the beam state
int ctl_master[N_BEAM];
logic [35:0] ctl_coef[2][N_BEAM][N_ELEM][N_TAP];
logic [31:0] ctl_shift[2][N_BEAM];

// Timing learnt from the block
int ctl_push_lat = -1;
int ctl_write_lat = -1;
int ctl_read_lat = -1;
int ctl_judge_offset = -1;

// Last command loaded and the judgement of the last push
int ctl_cmd_kind = 0;
int ctl_cmd_beam = 0;
bit ctl_cmd_imm = 0;
logic [63:0] ctl_cmd_ts = '0;
longint unsigned ctl_judge_cyc = 0;
logic [63:0] ctl_judge_now = '0;
logic [63:0] ctl_ins_t = '0;

// Per-cycle history of now, irq and outputs
localparam int CTL_HIST = 8192;
logic [63:0] ctl_now_hist[CTL_HIST];
longint unsigned ctl_now_cyc[CTL_HIST];
bit ctl_irq_hist[CTL_HIST];
longint unsigned ctl_irq_cyc[CTL_HIST];

// Output recorder
localparam int CTL_REC_MAX = 16384;
bit ctl_rec_on = 0;
int ctl_rec_n[N_BEAM];
logic [63:0] ctl_rec_tag[N_BEAM][CTL_REC_MAX];
logic [15:0] ctl_rec_tid[N_BEAM][CTL_REC_MAX];
logic [31:0] ctl_rec_data[N_BEAM][CTL_REC_MAX];
longint unsigned ctl_rec_cyc[N_BEAM][CTL_REC_MAX];

// Output count inside a window of cycles
longint unsigned ctl_quiet_lo = 1;
longint unsigned ctl_quiet_hi = 0;
int ctl_quiet_hits = 0;

// Cycles in which s_tx_tready or s_nav_tready must be low, then high
longint unsigned ctl_tx_low[2] = '{1, 0};
longint unsigned ctl_tx_high[2] = '{1, 0};
longint unsigned ctl_nav_low[2] = '{1, 0};
longint unsigned ctl_nav_high[2] = '{1, 0};

// Cycles between two resets of one port, in which its ready must be high
longint unsigned ctl_tx_gap[2] = '{1, 0};
longint unsigned ctl_nav_gap[2] = '{1, 0};

initial begin
  for (int b = 0; b < N_BEAM; b++) begin
    ctl_master[b] = 0;
    ctl_rec_n[b] = 0;
    ctl_shift[0][b] = CTL_SHIFT_RESET;
    ctl_shift[1][b] = CTL_SHIFT_RESET;
  end
end

// Record the cycle that starts, and the outputs and irq of the cycle that ended
always @(posedge clk) begin
  longint unsigned c;
  ctl_now_hist[u_log.cyc%CTL_HIST] = u_log.now_cur;
  ctl_now_cyc[u_log.cyc%CTL_HIST]  = u_log.cyc;
  if (obs_started) begin
    c = obs_cyc;
    ctl_irq_hist[c%CTL_HIST] = irq;
    ctl_irq_cyc[c%CTL_HIST] = c;
    for (int p = 0; p < N_BEAM; p++) begin
      if (m_beam_tvalid[p] === 1'b1) begin
        if (c >= ctl_quiet_lo && c <= ctl_quiet_hi) ctl_quiet_hits++;
        if (ctl_rec_on && ctl_rec_n[p] < CTL_REC_MAX) begin
          ctl_rec_tag[p][ctl_rec_n[p]]  = m_beam_tuser[64*p+:64];
          ctl_rec_tid[p][ctl_rec_n[p]]  = m_beam_tid[16*p+:16];
          ctl_rec_data[p][ctl_rec_n[p]] = m_beam_tdata[32*p+:32];
          ctl_rec_cyc[p][ctl_rec_n[p]]  = c;
          ctl_rec_n[p]++;
        end
      end
    end

    // Check ready in the planned windows
    if (c >= ctl_tx_gap[0] && c <= ctl_tx_gap[1]) begin
      if (s_tx_tready !== '1)
        $error("[%0d] ctl: s_tx_tready %b between two transmit resets", c, s_tx_tready);
    end else if (c >= ctl_tx_low[0] && c <= ctl_tx_low[1] && s_tx_tready !== '0)
      $error("[%0d] ctl: s_tx_tready %b in a transmit reset", c, s_tx_tready);
    if (c >= ctl_tx_high[0] && c <= ctl_tx_high[1] && s_tx_tready !== '1)
      $error("[%0d] ctl: s_tx_tready %b after a transmit reset", c, s_tx_tready);
    if (c >= ctl_nav_gap[0] && c <= ctl_nav_gap[1]) begin
      if (s_nav_tready !== 1'b1)
        $error("[%0d] ctl: s_nav_tready %b between two control-plane resets", c, s_nav_tready);
    end else if (c >= ctl_nav_low[0] && c <= ctl_nav_low[1] && s_nav_tready !== 1'b0)
      $error("[%0d] ctl: s_nav_tready %b in a control-plane reset", c, s_nav_tready);
    if (c >= ctl_nav_high[0] && c <= ctl_nav_high[1] && s_nav_tready !== 1'b1)
      $error("[%0d] ctl: s_nav_tready %b after a control-plane reset", c, s_nav_tready);

    // Refuse transmit and navigation transfers while rst_n holds the block
    if (!rst_n && (s_tx_tready !== '0 || s_nav_tready !== 1'b0))
      $error(
          "[%0d] ctl: transfer ready in reset (s_tx_tready %b, s_nav_tready %b)",
          c,
          s_tx_tready,
          s_nav_tready
      );
  end
end

// Time base lookups

function automatic logic [63:0] ctl_now_at(longint unsigned c);
  if (c == cyc_now()) return ts_now_model();
  if (c > cyc_now() || ctl_now_cyc[c%CTL_HIST] != c) begin
    $error("[%0d] ctl: now of cycle %0d is not in the history", cyc_now(), c);
    return '0;
  end
  return ctl_now_hist[c%CTL_HIST];
endfunction

// Cycle in which now reaches a value, counting on no load in between
function automatic longint unsigned ctl_cyc_of(logic [63:0] t);
  return cyc_now() + longint'(t - ts_now_model());
endfunction

// Cycle in the recent history whose now had a value, or 0
function automatic longint unsigned ctl_find_now(logic [63:0] t);
  for (longint unsigned c = cyc_now(); c + CTL_HIST > cyc_now() + 8 && c > 0; c--) begin
    if (ctl_now_cyc[c%CTL_HIST] == c && ctl_now_hist[c%CTL_HIST] == t) return c;
  end
  return 0;
endfunction

function automatic bit ctl_irq_at(longint unsigned c);
  if (ctl_irq_cyc[c%CTL_HIST] != c) begin
    $error("[%0d] ctl: irq of cycle %0d is not in the history", cyc_now(), c);
    return 1'b0;
  end
  return ctl_irq_hist[c%CTL_HIST];
endfunction

task automatic ctl_wait_until(input longint unsigned c, input string what);
  if (cyc_now() > c)
    $error("[%0d] ctl: %s planned for cycle %0d, which has passed", cyc_now(), what, c);
  while (cyc_now() < c) @(posedge clk);
endtask

task automatic ctl_wait_now(input logic [63:0] t);
  while (ts_now_model() < t) @(posedge clk);
endtask

// Register access

task automatic ctl_wr(input logic [15:0] addr, input logic [31:0] data,
                      input logic [1:0] expect_resp = CTL_OKAY, input logic [3:0] strb = 4'hF);
  logic [1:0] resp;
  axil_write(addr, data, strb, resp);
  if (resp !== expect_resp)
    $error(
        "[%0d] ctl: write %04h = %08h strb %h: response %0d, expected %0d",
        b_last_cyc,
        addr,
        data,
        strb,
        resp,
        expect_resp
    );
endtask

task automatic ctl_rd(input logic [15:0] addr, output logic [31:0] data,
                      input logic [1:0] expect_resp = CTL_OKAY);
  logic [1:0] resp;
  axil_read(addr, data, resp);
  if (resp !== expect_resp)
    $error("[%0d] ctl: read %04h: response %0d, expected %0d", r_last_cyc, addr, resp, expect_resp);
  if (resp === CTL_SLVERR && data !== '0)
    $error("[%0d] ctl: read %04h refused with data %08h, expected 0", r_last_cyc, addr, data);
endtask

task automatic ctl_expect(input logic [15:0] addr, input logic [31:0] value,
                          input logic [31:0] mask = '1, input string what = "");
  logic [31:0] data;
  ctl_rd(addr, data);
  if ((data & mask) !== (value & mask))
    $error(
        "[%0d] ctl: %s read %04h = %08h, expected %08h under mask %08h",
        r_last_cyc,
        what,
        addr,
        data,
        value,
        mask
    );
endtask

task automatic ctl_rd64(input logic [15:0] addr_lo, output logic [63:0] value);
  logic [31:0] low;
  logic [31:0] high;
  ctl_rd(addr_lo, low);
  ctl_rd(addr_lo + 16'd4, high);
  value = {high, low};
endtask

task automatic ctl_expect64(input logic [15:0] addr_lo, input logic [63:0] value,
                            input string what);
  logic [63:0] data;
  ctl_rd64(addr_lo, data);
  if (data !== value) $error("[%0d] ctl: %s %0h, expected %0h", r_last_cyc, what, data, value);
endtask

// Write so that BVALID rises in a given cycle, using the learnt write latency
task automatic ctl_wr_at(input logic [15:0] addr, input logic [31:0] data,
                         input longint unsigned b_cycle, input string what);
  logic [1:0] resp;
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  ctl_wait_until(b_cycle - ctl_write_lat, what);
  axil_write(addr, data, 4'hF, resp);
  if (resp !== CTL_OKAY)
    $error("[%0d] ctl: %s write %04h response %0d", b_last_cyc, what, addr, resp);
  if (longint'(b_last_cyc) != b_cycle)
    $error(
        "[%0d] ctl: %s meant for cycle %0d, BVALID rose in %0d",
        cyc_now(),
        what,
        b_cycle,
        b_last_cyc
    );
endtask

// Measure the write latency with a write that changes nothing
task automatic ctl_learn_write_lat();
  longint unsigned start;
  logic [1:0] resp;
  start = cyc_now();
  axil_write(CTL_REG_INT_STAT, 32'd0, 4'hF, resp);
  ctl_write_lat = int'(longint'(b_last_cyc) - longint'(start));
  if (resp !== CTL_OKAY) $error("[%0d] ctl: W1C of nothing got response %0d", b_last_cyc, resp);
  $display("[%0d] ctl: write latency %0d cycles from the call to BVALID", cyc_now(), ctl_write_lat);
endtask

// Start a read so that RVALID should rise in a given cycle, using the learnt read latency
task automatic ctl_rd_timed(input logic [15:0] addr, output logic [31:0] data,
                            input longint unsigned r_cycle);
  logic [1:0] resp;
  if (ctl_read_lat < 0) ctl_learn_read_lat();
  ctl_wait_until(r_cycle - ctl_read_lat, "timed read");
  axil_read(addr, data, resp);
  if (resp !== CTL_OKAY) $error("[%0d] ctl: timed read %04h response %0d", r_last_cyc, addr, resp);
endtask

// Measure the read latency with a read of ID
task automatic ctl_learn_read_lat();
  longint unsigned start;
  logic [31:0] data;
  logic [1:0] resp;
  start = cyc_now();
  axil_read(CTL_REG_ID, data, resp);
  ctl_read_lat = int'(longint'(r_last_cyc) - longint'(start));
  if (resp !== CTL_OKAY) $error("[%0d] ctl: read of ID got response %0d", r_last_cyc, resp);
  $display("[%0d] ctl: read latency %0d cycles from the call to RVALID", cyc_now(), ctl_read_lat);
endtask

function automatic logic [15:0] ctl_beam_reg(int beam, logic [15:0] offset);
  return CTL_BEAM_WINDOW + 16'(64 * beam) + offset;
endfunction

function automatic logic [15:0] ctl_elem_reg(int elem, logic [15:0] offset);
  return CTL_ELEM_WINDOW + 16'(64 * elem) + offset;
endfunction

function automatic logic [15:0] ctl_coef_reg(int bank, int beam, int elem, int tap, int part);
  return CTL_COEF_WINDOW + 16'(8192 * bank + 2048 * beam + 64 * elem + 8 * tap + 4 * part);
endfunction

// Interrupt status

task automatic ctl_expect_status(input logic [31:0] value, input logic [31:0] mask,
                                 input string what);
  ctl_expect(CTL_REG_INT_STAT, value, mask, what);
endtask

task automatic ctl_clear_status();
  ctl_wr(CTL_REG_INT_STAT, CTL_IRQ_ALL);
endtask

// Shadow state

task automatic ctl_expect_shadow(input int beam, input int state, input string what);
  logic [31:0] data;
  ctl_rd(CTL_REG_SHADOW_STATE, data);
  ctl_check_shadow(data, beam, state, what);
endtask

function automatic void ctl_check_shadow(logic [31:0] data, int beam, int state, string what);
  if (data[2*beam+:2] !== 2'(state) || data[16+beam] !== 1'(ctl_master[beam]))
    $error(
        "[%0d] ctl: %s beam %0d shadow %0d master %0d, expected %0d and %0d",
        r_last_cyc,
        what,
        beam,
        data[2*beam+:2],
        data[16+beam],
        state,
        ctl_master[beam]
    );
  if ((data & ~((CTL_BEAMS << 16) | 32'((1 << (2 * N_BEAM)) - 1))) !== '0)
    $error("[%0d] ctl: SHADOW_STATE %08h has bits beyond the build", r_last_cyc, data);
endfunction

// Several beams from one read, a state below 0 is not checked
task automatic ctl_expect_shadows(input int state[4], input string what);
  logic [31:0] data;
  ctl_rd(CTL_REG_SHADOW_STATE, data);
  for (int b = 0; b < N_BEAM; b++) if (state[b] >= 0) ctl_check_shadow(data, b, state[b], what);
endtask

// Coefficients: kind 0 one value on element 0 tap 0, kind 1 small random, kind 2 zero
task automatic ctl_write_shadow(input int beam, input int kind, input logic [35:0] value,
                                input int shift);
  int bank;
  logic [35:0] coef;
  bank = 1 - ctl_master[beam];
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      case (kind)
        0: coef = (e == 0 && k == 0) ? value : '0;
        1: coef = {18'($signed(9'($urandom))), 18'($signed(9'($urandom)))};
        default: coef = '0;
      endcase
      ctl_coef[bank][beam][e][k] = coef;
      ctl_wr(ctl_coef_reg(bank, beam, e, k, 0), {14'd0, coef[17:0]});
      ctl_wr(ctl_coef_reg(bank, beam, e, k, 1), {14'd0, coef[35:18]});
    end
  end
  ctl_shift[bank][beam] = (CTL_SHIFT_RESET & ~32'h1F) | 32'(shift);
  ctl_wr(ctl_beam_reg(beam, bank == 0 ? CTL_BEAM_SHIFT0 : CTL_BEAM_SHIFT1),
         ctl_shift[bank][beam]);
endtask

// Commands

function automatic logic [31:0] ctl_ctrl_word(int kind, int beam, bit immediate);
  return {23'd0, immediate, 2'd0, 2'(beam), 2'd0, 2'(kind)};
endfunction

// Map word from a port-to-beam list and port enables, the same for receive and transmit
function automatic logic [31:0] ctl_map(int beam_of[4], logic [3:0] enable);
  logic [31:0] word = '0;
  for (int p = 0; p < N_BEAM; p++) begin
    word[2*p+:2] = 2'(beam_of[p]);
    word[8+p] = enable[p];
  end
  word[23:16] = word[7:0];
  word[27:24] = word[11:8];
  return word;
endfunction

function automatic logic [31:0] ctl_map_identity();
  return ctl_map('{0, 1, 2, 3}, 4'hF);
endfunction

// Another valid map: ports 0 and 1 swapped, or port 0 off in a one-beam build
function automatic logic [31:0] ctl_map_other();
  if (N_BEAM == 1) return ctl_map('{0, 1, 2, 3}, 4'h0);
  return ctl_map('{1, 0, 2, 3}, 4'hF);
endfunction

// Ports rotated by one
function automatic logic [31:0] ctl_map_rotated();
  int beam_of[4];
  for (int p = 0; p < 4; p++) beam_of[p] = (p + 1) % N_BEAM;
  return ctl_map(beam_of, 4'hF);
endfunction

task automatic ctl_cmd_load(input int kind, input int beam, input bit immediate,
                            input logic [63:0] ts, input logic [31:0] arg0,
                            input logic [31:0] arg1);
  ctl_wr(CTL_REG_CMD_TS_LO, ts[31:0]);
  ctl_wr(CTL_REG_CMD_TS_HI, ts[63:32]);
  ctl_wr(CTL_REG_CMD_ARG0, arg0);
  ctl_wr(CTL_REG_CMD_ARG1, arg1);
  ctl_wr(CTL_REG_CMD_CTRL, ctl_ctrl_word(kind, beam, immediate));
  ctl_cmd_kind = kind;
  ctl_cmd_beam = beam;
  ctl_cmd_imm  = immediate;
  ctl_cmd_ts   = ts;
endtask

// Push the loaded command, optionally starting in a planned cycle, and check the outcome
// The entry count is checked only while the pushed entry cannot have been applied
task automatic ctl_cmd_push(input int reason, input int count = -1,
                            input longint unsigned start = 0);
  logic [1:0] resp;
  logic [63:0] ins_now;
  logic [63:0] ins_t;
  logic [31:0] status;
  longint unsigned called;
  longint unsigned judged;
  bit still_queued;

  if (start != 0) ctl_wait_until(start, "push");
  called = cyc_now();
  axil_write(CTL_REG_CMD_PUSH, 32'd1, 4'hF, resp);
  if (!axil_ready_random && axil_order == 0) ctl_push_lat = int'(longint'(b_last_cyc) - called);
  if (resp !== ((reason == CTL_REASON_NONE) ? CTL_OKAY : CTL_SLVERR))
    $error(
        "[%0d] ctl: push kind %0d beam %0d ts %0h: response %0d, expected reason %0d",
        b_last_cyc,
        ctl_cmd_kind,
        ctl_cmd_beam,
        ctl_cmd_ts,
        resp,
        reason
    );

  // Outcome
  ctl_rd(CTL_REG_SEQ_STATUS, status);
  if (status[8] !== (reason != CTL_REASON_NONE) || status[11:9] !== 3'(reason))
    $error(
        "[%0d] ctl: SEQ_STATUS %08h after a push, expected refused %0d reason %0d",
        r_last_cyc,
        status,
        reason != CTL_REASON_NONE,
        reason
    );
  still_queued = !ctl_cmd_imm && ctl_cmd_ts - CTL_A > ctl_now_at(longint'(r_last_cyc));
  if (count >= 0 && (reason != CTL_REASON_NONE || still_queued) && status[4:0] !== 5'(count))
    $error(
        "[%0d] ctl: SEQ_STATUS %08h holds %0d entries, expected %0d",
        r_last_cyc,
        status,
        status[4:0],
        count
    );
  if (status[31:12] !== '0 || status[7:5] !== '0)
    $error("[%0d] ctl: SEQ_STATUS %08h has reserved bits set", r_last_cyc, status);

  // Judgement: now and timestamp as recorded
  ctl_rd64(CTL_REG_LAST_INS_NOW_LO, ins_now);
  ctl_rd64(CTL_REG_LAST_INS_T_LO, ins_t);
  if (ctl_judge_offset < 0) begin
    judged = ctl_find_now(ins_now);
    ctl_judge_offset = int'(longint'(b_last_cyc) - longint'(judged));
    $display("[%0d] ctl: judgement %0d cycles before BVALID, push latency %0d", cyc_now(),
             ctl_judge_offset, ctl_push_lat);
    if (judged == 0 || ctl_judge_offset != CTL_JUDGE_BEFORE_B)
      $error(
          "[%0d] ctl: LAST_INS_NOW %0h is %0d cycles before BVALID, expected %0d",
          cyc_now(),
          ins_now,
          ctl_judge_offset,
          CTL_JUDGE_BEFORE_B
      );
  end
  ctl_judge_cyc = longint'(b_last_cyc) - CTL_JUDGE_BEFORE_B;
  ctl_judge_now = ctl_now_at(ctl_judge_cyc);
  ctl_ins_t = ins_t;
  if (ins_now !== ctl_judge_now)
    $error(
        "[%0d] ctl: LAST_INS_NOW %0h, now two cycles before BVALID was %0h",
        r_last_cyc,
        ins_now,
        ctl_judge_now
    );
  if (ctl_cmd_imm && ins_t !== ctl_judge_now + CTL_D_MIN)
    $error(
        "[%0d] ctl: immediate command got LAST_INS_T %0h for a judgement at %0h",
        r_last_cyc,
        ins_t,
        ctl_judge_now
    );
  if (!ctl_cmd_imm && ins_t !== ctl_cmd_ts)
    $error("[%0d] ctl: LAST_INS_T %0h, pushed with %0h", r_last_cyc, ins_t, ctl_cmd_ts);

  // A late command leaves its timestamp and fields behind
  if (reason == CTL_REASON_LATE) begin
    ctl_expect64(CTL_REG_LATE_TS_LO, ctl_cmd_ts, "LATE_TS");
    ctl_expect(CTL_REG_LATE_CMD, 32'(ctl_cmd_kind) | 32'(ctl_cmd_beam) << 4 | 32'(ctl_cmd_imm) << 8,
               '1, "LATE_CMD");
  end
endtask

task automatic ctl_command(input int kind, input int beam, input bit immediate,
                           input logic [63:0] ts, input logic [31:0] arg0, input logic [31:0] arg1,
                           input int reason = CTL_REASON_NONE, input int count = -1);
  ctl_cmd_load(kind, beam, immediate, ts, arg0, arg1);
  ctl_cmd_push(reason, count);
endtask

// First cycle of a push whose judgement falls in a given cycle
function automatic longint unsigned ctl_push_start(longint unsigned judge_cycle);
  return judge_cycle + ctl_judge_offset - ctl_push_lat;
endfunction

// Mark shadows ready, swap them in and wait out the guard
task automatic ctl_swap_in(input logic [31:0] mask, input bit immediate, input int lead);
  logic [63:0] landed;
  ctl_wr(CTL_REG_SHADOW_CTRL, mask);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) ctl_expect_shadow(b, CTL_READY, "after READY");
  ctl_command(CTL_KIND_SWAP, 0, immediate, ts_now_model() + lead, mask, 32'd0);
  landed = ctl_ins_t;
  ctl_wait_now(landed - CTL_A + 2);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) ctl_master[b] ^= 1;
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) ctl_expect_shadow(b, CTL_GUARD, "after the swap");
  ctl_wait_now(landed - CTL_A + CTL_GUARD_LEN + 4);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) ctl_expect_shadow(b, CTL_FREE, "after the guard");
endtask

// Load every beam's shadow and swap it in while the inputs are idle
task automatic ctl_bringup(input int kind, input int shift);
  elem_idle();
  for (int b = 0; b < N_BEAM; b++) ctl_write_shadow(b, kind, {18'd0, 18'(1000 * (b + 1))}, shift);
  ctl_swap_in(CTL_BEAMS, 1, 0);
  $display("[%0d] ctl: bring-up done, bank 1 active on every beam", cyc_now());
endtask

// Output recorder

task automatic ctl_rec_start();
  for (int p = 0; p < N_BEAM; p++) ctl_rec_n[p] = 0;
  ctl_rec_on = 1;
endtask

function automatic int ctl_rec_find(int port, logic [63:0] tag);
  for (int k = ctl_rec_n[port] - 1; k >= 0; k--) if (ctl_rec_tag[port][k] == tag) return k;
  return -1;
endfunction

// Wait until the output of a tag has left, counting on no load in between
task automatic ctl_wait_tag_out(input logic [63:0] tag);
  ctl_wait_now(tag + CTL_L_RX + 2);
endtask

// Beam on each port of the tags just before and at a switch
task automatic ctl_expect_map_switch(input logic [63:0] tag, input logic [31:0] earlier,
                                     input logic [31:0] after, input string what);
  int k;
  for (int p = 0; p < N_BEAM; p++) begin
    k = ctl_rec_find(p, tag - 1);
    if (earlier[8+p] && (k < 0 || ctl_rec_tid[p][k][7:0] !== 8'(earlier[2*p+:2])))
      $error(
          "[%0d] ctl: %s port %0d tag %0h: tid %0h (found %0d), expected beam %0d",
          cyc_now(),
          what,
          p,
          tag - 1,
          k >= 0 ? ctl_rec_tid[p][k] : 16'hFFFF,
          k >= 0,
          earlier[2*p+:2]
      );
    if (!earlier[8+p] && k >= 0)
      $error(
          "[%0d] ctl: %s port %0d tag %0h output on a disabled port", cyc_now(), what, p, tag - 1
      );
    k = ctl_rec_find(p, tag);
    if (after[8+p] && (k < 0 || ctl_rec_tid[p][k][7:0] !== 8'(after[2*p+:2])))
      $error(
          "[%0d] ctl: %s port %0d tag %0h: tid %0h (found %0d), expected beam %0d",
          cyc_now(),
          what,
          p,
          tag,
          k >= 0 ? ctl_rec_tid[p][k] : 16'hFFFF,
          k >= 0,
          after[2*p+:2]
      );
    if (!after[8+p] && k >= 0)
      $error("[%0d] ctl: %s port %0d tag %0h output on a disabled port", cyc_now(), what, p, tag);
  end
endtask

// Every tag from first to last once, in order, one cycle apart
task automatic ctl_expect_tags(input int port, input logic [63:0] first, input logic [63:0] last,
                               input string what);
  int k;
  k = ctl_rec_find(port, first);
  if (k < 0) begin
    $error("[%0d] ctl: %s port %0d no output for tag %0h", cyc_now(), what, port, first);
    return;
  end
  for (logic [63:0] t = first + 1; t <= last; t++) begin
    k++;
    if (k >= ctl_rec_n[port] || ctl_rec_tag[port][k] !== t ||
        ctl_rec_cyc[port][k] != ctl_rec_cyc[port][k-1] + 1) begin
      $error("[%0d] ctl: %s port %0d after tag %0h: next output tag %0h in cycle %0d", cyc_now(),
             what, port, t - 1, k < ctl_rec_n[port] ? ctl_rec_tag[port][k] : '1,
             k < ctl_rec_n[port] ? ctl_rec_cyc[port][k] : 0);
      return;
    end
  end
endtask

// In-phase level of a recorded output, against zi / 4 for a phase of zero
task automatic ctl_expect_level(input int port, input logic [63:0] tag, input int beam,
                                input longint zi, input string what);
  int k;
  longint out_i;
  longint out_q;
  longint expect_i;
  k = ctl_rec_find(port, tag);
  if (k < 0) begin
    $error("[%0d] ctl: %s port %0d no output for tag %0h", cyc_now(), what, port, tag);
    return;
  end
  out_i = longint'($signed(ctl_rec_data[port][k][15:0]));
  out_q = longint'($signed(ctl_rec_data[port][k][31:16]));
  expect_i = (zi * 131071 + 262144) >>> 19;
  if (ctl_rec_tid[port][k][7:0] !== 8'(beam) || out_i > expect_i + 2 || out_i < expect_i - 2 ||
      out_q > 2 || out_q < -2)
    $error(
        "[%0d] ctl: %s port %0d tag %0h: tid %0h data %0d %0d, expected beam %0d about %0d",
        cyc_now(),
        what,
        port,
        tag,
        ctl_rec_tid[port][k],
        out_i,
        out_q,
        beam,
        expect_i
    );
endtask

// Phase step between two consecutive outputs, degrees
function automatic real ctl_phase_step(int port, int k);
  real re0, im0, re1, im1;
  re0 = real'($signed(ctl_rec_data[port][k-1][15:0]));
  im0 = real'($signed(ctl_rec_data[port][k-1][31:16]));
  re1 = real'($signed(ctl_rec_data[port][k][15:0]));
  im1 = real'($signed(ctl_rec_data[port][k][31:16]));
  return $atan2(im1 * re0 - re1 * im0, re1 * re0 + im1 * im0) * 180.0 / 3.14159265358979;
endfunction

// Soft resets

task automatic ctl_expect_reset_bits(input logic [2:0] bits, input longint unsigned first,
                                     input string what);
  logic [31:0] data;
  longint unsigned called;
  called = cyc_now();
  ctl_rd(CTL_REG_RESET, data);

  // Only a read that lies wholly inside or wholly after the reset has a fixed answer
  if (called >= first && longint'(r_last_cyc) <= longint'(first) + CTL_RST_LEN - 1) begin
    if (data !== 32'(bits))
      $error(
          "[%0d] ctl: %s RESET %08h inside the reset from cycle %0d, expected %03b",
          r_last_cyc,
          what,
          data,
          first,
          bits
      );
  end else if (called >= first + CTL_RST_LEN) begin
    if (data !== '0)
      $error(
          "[%0d] ctl: %s RESET %08h after the reset from cycle %0d", r_last_cyc, what, data, first
      );
  end else begin
    $error("[%0d] ctl: %s read of RESET straddles the reset end, check not made", r_last_cyc, what);
  end
endtask

// Register table of the interface specification

function automatic logic [31:0] ctl_cap0();
  return 32'(N_ELEM) | 32'(N_BEAM) << 8 | 32'(N_TAP) << 12 | 32'(N_MAST) << 16;
endfunction

function automatic logic [31:0] ctl_cap1();
  return 32'(CTL_L_RX) | 32'(CTL_L_TX) << 8 | 32'(CTL_D_MIN) << 16 | 32'(CTL_A) << 24;
endfunction

// Elements half a wavelength apart centred on the origin, X with 12 fraction bits
function automatic logic [31:0] ctl_pos_reset(int elem);
  return {16'd0, 16'((2 * elem - (N_ELEM - 1)) * 1024)};
endfunction

task automatic ctl_reg_table(ref ctl_reg_t regs[$]);
  regs.delete();

  // Global registers; fixed masks leave out the bits that move on their own
  regs.push_back('{CTL_REG_ID, CTL_RO, CTL_ID_VALUE, '1, '1, "ID"});
  regs.push_back('{CTL_REG_VERSION, CTL_RO, CTL_VERSION_VALUE, '1, '1, "VERSION"});
  regs.push_back('{CTL_REG_CAP0, CTL_HWINIT, ctl_cap0(), '1, '1, "CAP0"});
  regs.push_back('{CTL_REG_CAP1, CTL_HWINIT, ctl_cap1(), '1, '1, "CAP1"});
  regs.push_back('{CTL_REG_CTRL, CTL_RW, '0, '1, 32'h6, "CTRL"});
  regs.push_back('{CTL_REG_RESET, CTL_RWAC, '0, '1, 32'h7, "RESET"});
  regs.push_back('{CTL_REG_CMD, CTL_RWAC, '0, '1, 32'h3, "CMD"});
  regs.push_back('{CTL_REG_INT_STAT, CTL_RW1C, '0, '1, CTL_IRQ_ALL, "INT_STAT"});
  regs.push_back('{CTL_REG_INT_STAT_EN, CTL_RW, CTL_IRQ_ALL, '1, CTL_IRQ_ALL, "INT_STAT_EN"});
  regs.push_back('{CTL_REG_INT_SIG_EN, CTL_RW, '0, '1, CTL_IRQ_ALL, "INT_SIG_EN"});
  regs.push_back('{CTL_REG_INT_FORCE, CTL_RWAC, '0, '1, CTL_IRQ_ALL, "INT_FORCE"});
  regs.push_back('{CTL_REG_TS_NOW_LO, CTL_RO, '0, '0, '1, "TS_NOW_LO"});
  regs.push_back('{CTL_REG_TS_NOW_HI, CTL_RO, '0, '0, '1, "TS_NOW_HI"});
  regs.push_back('{CTL_REG_TS_LOAD_LO, CTL_RW, '0, '1, '1, "TS_LOAD_LO"});
  regs.push_back('{CTL_REG_TS_LOAD_HI, CTL_RW, '0, '1, '1, "TS_LOAD_HI"});
  regs.push_back('{CTL_REG_FRAME_LEN, CTL_RW, '0, '1, '1, "FRAME_LEN"});
  regs.push_back('{CTL_REG_FRAME_NEXT_LO, CTL_RO, '0, '1, '1, "FRAME_NEXT_LO"});
  regs.push_back('{CTL_REG_FRAME_NEXT_HI, CTL_RO, '0, '1, '1, "FRAME_NEXT_HI"});
  regs.push_back('{CTL_REG_ELEM_EN, CTL_RW, CTL_ELEMS, '1, CTL_ELEMS, "ELEM_EN"});
  regs.push_back('{CTL_REG_CMD_TS_LO, CTL_RW, '0, '1, '1, "CMD_TS_LO"});
  regs.push_back('{CTL_REG_CMD_TS_HI, CTL_RW, '0, '1, '1, "CMD_TS_HI"});
  regs.push_back('{CTL_REG_CMD_ARG0, CTL_RW, '0, '1, '1, "CMD_ARG0"});
  regs.push_back('{CTL_REG_CMD_ARG1, CTL_RW, '0, '1, '1, "CMD_ARG1"});
  regs.push_back('{CTL_REG_CMD_CTRL, CTL_RW, '0, '1, 32'h133, "CMD_CTRL"});
  regs.push_back('{CTL_REG_CMD_PUSH, CTL_RWAC, '0, '1, 32'h1, "CMD_PUSH"});
  regs.push_back('{CTL_REG_SEQ_STATUS, CTL_RO, '0, '1, 32'hF1F, "SEQ_STATUS"});
  regs.push_back('{CTL_REG_LATE_TS_LO, CTL_RO, '0, '1, '1, "LATE_TS_LO"});
  regs.push_back('{CTL_REG_LATE_TS_HI, CTL_RO, '0, '1, '1, "LATE_TS_HI"});
  regs.push_back('{CTL_REG_LATE_CMD, CTL_RO, '0, '1, 32'h3_0133, "LATE_CMD"});
  regs.push_back('{CTL_REG_LAST_INS_NOW_LO, CTL_RO, '0, '1, '1, "LAST_INS_NOW_LO"});
  regs.push_back('{CTL_REG_LAST_INS_NOW_HI, CTL_RO, '0, '1, '1, "LAST_INS_NOW_HI"});
  regs.push_back('{CTL_REG_LAST_INS_T_LO, CTL_RO, '0, '1, '1, "LAST_INS_T_LO"});
  regs.push_back('{CTL_REG_LAST_INS_T_HI, CTL_RO, '0, '1, '1, "LAST_INS_T_HI"});
  regs.push_back('{CTL_REG_CANCEL_CNT, CTL_RO, '0, '1, 32'hFFFF, "CANCEL_CNT"});
  regs.push_back('{CTL_REG_SHADOW_CTRL, CTL_RWAC, '0, '1, 32'hF0F, "SHADOW_CTRL"});
  regs.push_back('{CTL_REG_SHADOW_STATE, CTL_RO, '0, '1, 32'hF_00FF, "SHADOW_STATE"});
  regs.push_back('{CTL_REG_BEAM_MAP, CTL_RO, ctl_map_identity(), '1, 32'h0FFF_0FFF, "BEAM_MAP"});

  // Adaptive loop, navigation, handover and tracker globals
  regs.push_back('{CTL_REG_TRAIN_SPACING, CTL_RW, 32'd8000, '1, '1, "TRAIN_SPACING"});
  regs.push_back('{CTL_REG_LOAD, CTL_RW, 32'h0010, '1, 32'hFFFF, "LOAD"});
  regs.push_back('{CTL_REG_Q_THRESH, CTL_RW, 32'h1000, '1, 32'hFFFF, "Q_THRESH"});
  regs.push_back('{CTL_REG_PEAK_THRESH, CTL_RW, 32'h40, '1, 32'hFF, "PEAK_THRESH"});
  regs.push_back('{CTL_REG_TX_LEVEL, CTL_RW, 32'h4000, '1, 32'hFFFF, "TX_LEVEL"});
  regs.push_back('{CTL_REG_FS_REF, CTL_RW, 32'h03_A83B, '1, 32'hFF_FFFF, "FS_REF"});
  regs.push_back('{CTL_REG_NAV_CTRL, CTL_RW, '0, '1, 32'hFF, "NAV_CTRL"});
  regs.push_back('{CTL_REG_COAST_AGE, CTL_RW, 32'd4000000, '1, '1, "COAST_AGE"});
  regs.push_back('{CTL_REG_MAX_AGE, CTL_RW, 32'd40000000, '1, '1, "MAX_AGE"});
  regs.push_back('{CTL_REG_SAMPLE_RATE, CTL_RW, 32'd400000000, '1, '1, "SAMPLE_RATE"});
  regs.push_back('{CTL_REG_NAV_STATUS, CTL_RO, '0, '1, 32'hFFFF_07FF, "NAV_STATUS"});
  regs.push_back('{CTL_REG_PRED_POS, CTL_RO, '0, '1, '1, "PRED_POS"});
  regs.push_back('{CTL_REG_PRED_VEL, CTL_RO, '0, '1, '1, "PRED_VEL"});
  regs.push_back('{CTL_REG_PRED_TS, CTL_RO, '0, '1, '1, "PRED_TS"});
  regs.push_back('{CTL_REG_HO_CTRL, CTL_RWAC, '0, '1, 32'h3, "HO_CTRL"});
  regs.push_back('{CTL_REG_HO_CFG, CTL_RW, 32'h2020_0801 | CTL_BEAMS << 24, '1,
                 32'h70FF_FFFF | CTL_BEAMS << 24, "HO_CFG"});
  regs.push_back('{CTL_REG_HO_MARGIN, CTL_RW, 32'h800, '1, 32'hF_FFFF, "HO_MARGIN"});
  regs.push_back('{CTL_REG_TRK_GAIN, CTL_RW, 32'h053E_14F9, '1, '1, "TRK_GAIN"});
  regs.push_back('{CTL_REG_TRK_CFG, CTL_RW, 32'h1000_0000, '1, '1, "TRK_CFG"});
  regs.push_back('{CTL_REG_TRK_ACQ, CTL_RW, 32'h10C7_0432, '1, '1, "TRK_ACQ"});
  regs.push_back('{CTL_REG_HO_STATUS, CTL_RO, '0, '1, 32'h3FFF_FFDF, "HO_STATUS"});
  regs.push_back('{CTL_REG_TRK_STATUS, CTL_RO, '0, '1, 32'h00FF_FFFF, "TRK_STATUS"});

  // Per-beam registers of the built beams
  for (int b = 0; b < N_BEAM; b++) begin
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_NCO_FREQ), CTL_RO, '0, '1, '1,
                   $sformatf("NCO_FREQ[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_NCO_RATE), CTL_RO, '0, '1, '1,
                   $sformatf("NCO_RATE[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_NCO_PHASE), CTL_RO, '0, '1, '1,
                   $sformatf("NCO_PHASE[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_CFG), CTL_RW, '0, '1, 32'hFF33,
                   $sformatf("BEAM_CFG[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_SHIFT0), CTL_SHADOW_RW, CTL_SHIFT_RESET, '1,
                   CTL_SHIFT_FIELDS, $sformatf("SHIFT0[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_SHIFT1), CTL_SHADOW_RW, CTL_SHIFT_RESET, '1,
                   CTL_SHIFT_FIELDS, $sformatf("SHIFT1[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_OUT_SAT_CNT), CTL_RO, '0, '1, 32'hFFFF,
                   $sformatf("OUT_SAT_CNT[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_TRAIN_OFFSET), CTL_RW, '0, '1, '1,
                   $sformatf("TRAIN_OFFSET[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_TRAIN_CFG), CTL_RW, CTL_TRAIN_CFG_RESET, '1,
                   CTL_TRAIN_CFG_FIELDS, $sformatf("TRAIN_CFG[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_DIR), CTL_RW, '0, '1, '1,
                   $sformatf("DIR[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_CARRIER), CTL_RW, 32'h4000, '1, 32'hFFFF,
                   $sformatf("CARRIER[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_TRAIN_CTRL), CTL_RWAC, '0, '1, 32'h1,
                   $sformatf("TRAIN_CTRL[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_TRAIN_STAT), CTL_RO, '0, '1, 32'hFFFF_0FFF,
                   $sformatf("TRAIN_STAT[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_RESID_FREQ), CTL_RO, '0, '1, '1,
                   $sformatf("RESID_FREQ[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_PHI_MEAS), CTL_RO, '0, '1, '1,
                   $sformatf("PHI_MEAS[%0d]", b)});
    regs.push_back('{ctl_beam_reg(b, CTL_BEAM_THETA_REF), CTL_RO, '0, '1, '1,
                   $sformatf("THETA_REF[%0d]", b)});
  end

  // Per-element registers of the built elements
  for (int e = 0; e < N_ELEM; e++) begin
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_DC), CTL_RW, '0, '1, '1, $sformatf("DC[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_GAIN_I), CTL_RW, 32'h1_0000, '1, 32'h3_FFFF,
                   $sformatf("GAIN_I[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_GAIN_Q), CTL_RW, '0, '1, 32'h3_FFFF,
                   $sformatf("GAIN_Q[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_SKEW), CTL_RW, '0, '1, 32'hF,
                   $sformatf("SKEW[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_FS_CNT), CTL_RO, '0, '1, 32'hFFFF,
                   $sformatf("FS_CNT[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_SAT_CNT), CTL_RO, '0, '1, 32'hFFFF,
                   $sformatf("SAT_CNT[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_MISS_CNT), CTL_RO, '0, '1, 32'hFFFF,
                   $sformatf("MISS_CNT[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_TX_CAL_I), CTL_RW, 32'h1_0000, '1, 32'h3_FFFF,
                   $sformatf("TX_CAL_I[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_TX_CAL_Q), CTL_RW, '0, '1, 32'h3_FFFF,
                   $sformatf("TX_CAL_Q[%0d]", e)});
    regs.push_back('{ctl_elem_reg(e, CTL_ELEM_POS), CTL_RW, ctl_pos_reset(e), '1, '1,
                   $sformatf("POS[%0d]", e)});
  end
endtask

// Reset value of every register; the receive and transmit resets may still run
task automatic ctl_expect_reset_values(input string what);
  ctl_reg_t regs[$];
  logic [31:0] data;
  logic [31:0] fixed;
  ctl_reg_table(regs);
  foreach (regs[k]) begin
    fixed = regs[k].fixed;
    if (regs[k].addr == CTL_REG_RESET) fixed = 32'hFFFF_FFF8;
    ctl_rd(regs[k].addr, data);
    if ((data & fixed) !== (regs[k].reset & fixed))
      $error(
          "[%0d] ctl: %s %s = %08h, reset value %08h under mask %08h",
          r_last_cyc,
          what,
          regs[k].name,
          data,
          regs[k].reset,
          fixed
      );
  end
  $display("[%0d] ctl: %s, %0d reset values read", cyc_now(), what, regs.size());
endtask

// Timed, immediate and late commands

task automatic ctl_test_timed();
  logic [31:0] map_id;
  logic [31:0] map_other;
  logic [63:0] landed;
  logic [63:0] t;
  longint unsigned judge_cycle;
  int k;

  map_id = ctl_map_identity();
  map_other = ctl_map_other();
  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  wait_cycles(40);

  // Immediate map change, which also gives the judgement offset
  ctl_command(CTL_KIND_MAP, 0, 1, 64'd0, map_other, 32'd0, CTL_REASON_NONE, 1);
  landed = ctl_ins_t;
  $display("[%0d] ctl: immediate map change judged at %0h lands on %0h", cyc_now(), ctl_judge_now,
           landed);
  ctl_wait_tag_out(landed + 2);
  ctl_expect_map_switch(landed, map_id, map_other, "immediate map change");
  ctl_expect(CTL_REG_BEAM_MAP, map_other, '1, "BEAM_MAP after the immediate change");
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue after the apply");

  // Timed change on the boundary, T = now + D_MIN
  judge_cycle = cyc_now() + 200;
  t = ctl_now_at(cyc_now()) + 200 + CTL_D_MIN;
  ctl_cmd_load(CTL_KIND_MAP, 0, 0, t, map_id, 32'd0);
  ctl_cmd_push(CTL_REASON_NONE, 1, ctl_push_start(judge_cycle));
  if (ctl_judge_now != t - CTL_D_MIN)
    $error(
        "[%0d] ctl: boundary push judged at %0h, planned %0h",
        cyc_now(),
        ctl_judge_now,
        t - CTL_D_MIN
    );
  $display("[%0d] ctl: push judged at %0h with T %0h accepted", cyc_now(), ctl_judge_now, t);
  ctl_wait_tag_out(t + 2);
  ctl_expect_map_switch(t, map_other, map_id, "timed map change on the boundary");
  ctl_expect(CTL_REG_BEAM_MAP, map_id, '1, "BEAM_MAP after the timed change");

  // One cycle late, T = now + D_MIN - 1
  ctl_clear_status();
  ctl_expect_status(32'd0, CTL_IRQ_SEQ, "after the clear");
  judge_cycle = cyc_now() + 200;
  t = ctl_now_at(cyc_now()) + 200 + CTL_D_MIN - 1;
  ctl_cmd_load(CTL_KIND_MAP, N_BEAM - 1, 0, t, map_other, 32'd0);
  ctl_cmd_push(CTL_REASON_LATE, 0, ctl_push_start(judge_cycle));
  if (ctl_judge_now != t - CTL_D_MIN + 1)
    $error(
        "[%0d] ctl: late push judged at %0h, planned %0h",
        cyc_now(),
        ctl_judge_now,
        t - CTL_D_MIN + 1
    );
  $display("[%0d] ctl: push judged at %0h with T %0h refused as late", cyc_now(), ctl_judge_now, t);
  ctl_expect_status(32'd1 << CTL_IRQ_LATE, CTL_IRQ_SEQ, "after a late push");
  ctl_wait_tag_out(t + 4);
  ctl_expect_map_switch(t, map_id, map_id, "late map change");
  ctl_expect(CTL_REG_BEAM_MAP, map_id, '1, "BEAM_MAP after a late push");

  // Late NCO load and swap far in the past, with other fields
  ctl_command(CTL_KIND_NCO, N_BEAM - 1, 0, 64'd3, 32'h1234_5678, 32'd0, CTL_REASON_LATE, 0);
  ctl_command(CTL_KIND_SWAP, 0, 0, ts_now_model(), 32'd1, 32'd0, CTL_REASON_LATE, 0);
  ctl_expect(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), 32'd0, '1, "NCO_FREQ after a late load");

  // The late bit clears by W1C and a zero write leaves it
  ctl_wr(CTL_REG_INT_STAT, ~(32'd1 << CTL_IRQ_LATE));
  ctl_expect_status(32'd1 << CTL_IRQ_LATE, 32'd1 << CTL_IRQ_LATE, "W1C of other bits");
  ctl_wr(CTL_REG_INT_STAT, 32'd1 << CTL_IRQ_LATE);
  ctl_expect_status(32'd0, 32'd1 << CTL_IRQ_LATE, "W1C of LATE");

  // Immediate NCO load, read back as applied
  ctl_command(CTL_KIND_NCO, 0, 1, 64'd0, 32'h0123_4567, 32'd0, CTL_REASON_NONE, 1);
  landed = ctl_ins_t;
  ctl_wait_now(landed + 2);
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_FREQ), 32'h0123_4567, '1, "NCO_FREQ after a load");
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_RATE), 32'd0, '1, "NCO_RATE after a load");

  // Every output tag arrived once, in order
  for (int p = 0; p < N_BEAM; p++) begin
    k = ctl_rec_n[p];
    if (k < 400) $error("ctl: port %0d only %0d outputs recorded", p, k);
    else ctl_expect_tags(p, ctl_rec_tag[p][0], ctl_rec_tag[p][k-1], "continuity");
  end
endtask

// Sixteen NCO loads at consecutive timestamps, a full queue and reason order

task automatic ctl_test_nco_burst();
  logic [63:0] base;
  logic [31:0] freq [CTL_QUEUE_DEPTH];
  logic [31:0] rate [CTL_QUEUE_DEPTH];

  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  wait_cycles(20);
  ctl_clear_status();

  // Sixteen loads of beam 0, the last with rate 0 so NCO_FREQ is fixed
  base = ts_now_model() + 2000;
  for (int k = 0; k < CTL_QUEUE_DEPTH; k++) begin
    freq[k] = 32'($urandom_range(0, 32'h7FFF_FFFF)) ^ ((k % 2) ? 32'h8000_0000 : 32'd0);
    rate[k] = (k == CTL_QUEUE_DEPTH - 1) ? 32'd0 : 32'($signed(20'($urandom)));
    ctl_command(CTL_KIND_NCO, 0, 0, base + k, freq[k], rate[k], CTL_REASON_NONE, k + 1);
  end

  // Full queue, and refusal reasons in their order
  ctl_command(CTL_KIND_NCO, N_BEAM - 1, 0, base + 100, 32'd5, 32'd0, CTL_REASON_FULL,
              CTL_QUEUE_DEPTH);
  ctl_expect_status(32'd1 << CTL_IRQ_QFULL, CTL_IRQ_SEQ, "after a push on a full queue");
  ctl_command(CTL_KIND_NCO, 0, 0, ts_now_model(), 32'd5, 32'd0, CTL_REASON_LATE, CTL_QUEUE_DEPTH);
  ctl_command(CTL_KIND_RESERVED, 0, 0, 64'd1, 32'd5, 32'd0, CTL_REASON_INVALID, CTL_QUEUE_DEPTH);
  ctl_command(CTL_KIND_SWAP, 0, 0, base + 100, 32'd1, 32'd0, CTL_REASON_FULL, CTL_QUEUE_DEPTH);
  ctl_expect_status(32'h13, CTL_IRQ_SEQ, "after the reason order pushes");
  if (ts_now_model() + CTL_A + 20 > base)
    $error("[%0d] ctl: pushes took too long, the loads may have started", cyc_now());
  ctl_expect(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), 32'd0, '1, "NCO_FREQ of a refused load");

  // All sixteen apply
  ctl_wait_now(base + 40);
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue after the loads");
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_FREQ), freq[CTL_QUEUE_DEPTH-1], '1,
             "NCO_FREQ after sixteen loads");
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_RATE), rate[CTL_QUEUE_DEPTH-1], '1,
             "NCO_RATE after sixteen loads");

  // The queue takes entries again
  ctl_command(CTL_KIND_NCO, 1 % N_BEAM, 1, 64'd0, 32'h0100_0000, 32'd0, CTL_REASON_NONE, 1);
  wait_cycles(300);
endtask

// Invalid commands

task automatic ctl_test_invalid();
  logic [31:0] data;
  logic [63:0] t;
  int beam_of[4];

  ctl_bringup(1, 10);
  elem_random(90);
  expect_outputs_per_valid(1);
  ctl_clear_status();
  t = ts_now_model() + 3000;

  // Reserved kind, empty swap mask, swap mask beyond the build
  ctl_command(CTL_KIND_RESERVED, 0, 0, t, 32'd1, 32'd0, CTL_REASON_INVALID, 0);
  ctl_expect_status(32'd1 << CTL_IRQ_CMD_INVALID, CTL_IRQ_SEQ, "after a reserved kind");
  ctl_command(CTL_KIND_RESERVED, 0, 1, t, 32'd1, 32'd0, CTL_REASON_INVALID, 0);
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd0, 32'd0, CTL_REASON_INVALID, 0);
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1 << N_BEAM, 32'd0, CTL_REASON_INVALID, 0);
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'h8000_0000, 32'd0, CTL_REASON_INVALID, 0);

  // A map naming one beam twice, on the receive or on the transmit side
  if (N_BEAM >= 2) begin
    ctl_command(CTL_KIND_MAP, 0, 0, t, ctl_map('{1, 1, 2, 3}, 4'hF), 32'd0, CTL_REASON_INVALID, 0);
    data = ctl_map_identity();
    data[17:16] = 2'd1;
    ctl_command(CTL_KIND_MAP, 0, 0, t, data, 32'd0, CTL_REASON_INVALID, 0);
    data = ctl_map_identity();
    data[1:0] = 2'd1;
    ctl_command(CTL_KIND_MAP, 0, 1, t, data, 32'd0, CTL_REASON_INVALID, 0);
  end

  // Beams beyond the build
  if (N_BEAM < 4) begin
    ctl_command(CTL_KIND_NCO, N_BEAM, 0, t, 32'd1, 32'd0, CTL_REASON_INVALID, 0);
    ctl_command(CTL_KIND_NCO, 3, 1, t, 32'd1, 32'd0, CTL_REASON_INVALID, 0);
    for (int p = 0; p < 4; p++) beam_of[p] = p % N_BEAM;
    beam_of[0] = N_BEAM;
    ctl_command(CTL_KIND_MAP, 0, 0, t, ctl_map(beam_of, 4'h1), 32'd0, CTL_REASON_INVALID, 0);
  end

  // Invalid comes before late
  ctl_clear_status();
  ctl_expect64(CTL_REG_LATE_TS_LO, 64'd0, "LATE_TS before any late push");
  ctl_command(CTL_KIND_RESERVED, 0, 0, 64'd5, 32'd1, 32'd0, CTL_REASON_INVALID, 0);
  ctl_command(CTL_KIND_SWAP, 0, 0, 64'd5, 32'd0, 32'd0, CTL_REASON_INVALID, 0);
  ctl_expect_status(32'd1 << CTL_IRQ_CMD_INVALID, CTL_IRQ_SEQ, "after an invalid late push");
  ctl_expect64(CTL_REG_LATE_TS_LO, 64'd0, "LATE_TS after an invalid push");

  // A duplicate on a disabled port is valid, and a swap of a free shadow is refused as such
  if (N_BEAM >= 2) begin
    ctl_command(CTL_KIND_MAP, 0, 0, t, ctl_map('{1, 1, 2, 3}, 4'hE), 32'd0, CTL_REASON_NONE, 1);
    ctl_command(CTL_KIND_MAP, 0, 0, t + 1, ctl_map_identity(), 32'd0, CTL_REASON_NONE, 2);
  end
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0, CTL_REASON_SWAP);
  ctl_expect_status(32'h18, CTL_IRQ_SEQ, "after a refused swap");
  ctl_expect(CTL_REG_BEAM_MAP, ctl_map_identity(), '1, "BEAM_MAP after refused maps");
  ctl_expect(CTL_REG_SHADOW_STATE, 32'(CTL_BEAMS) << 16, '1, "SHADOW_STATE after refused swaps");
  wait_cycles(200);
endtask

// One timestamp for several targets

task automatic ctl_test_same_ts();
  logic [63:0] t;
  logic [31:0] map_id;
  logic [31:0] map_swapped;
  logic [31:0] map_rot;
  logic [31:0] data;
  longint level[4];
  longint level_new[4];
  real step;
  int k;

  map_id = ctl_map_identity();
  map_swapped = ctl_map_other();
  map_rot = ctl_map_rotated();

  // Beam b has one coefficient 1000 (b + 1) on element 0, shift 0
  ctl_bringup(0, 0);
  for (int b = 0; b < N_BEAM; b++) level[b] = 16 * 1000 * (b + 1);
  elem_const({16'd0, 16'd16});
  expect_outputs_per_valid(1);
  ctl_rec_start();
  wait_cycles(40);

  // Swap of beam 0 and a map change at one timestamp
  ctl_write_shadow(0, 0, {18'd0, 18'd2500}, 0);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  t = ts_now_model() + 400;
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_MAP, 0, 0, t, map_swapped, 32'd0, CTL_REASON_NONE, 2);
  ctl_wait_tag_out(t + 4);
  ctl_master[0] = 1 - ctl_master[0];
  ctl_expect_map_switch(t, map_id, map_swapped, "map change with a swap");
  for (int p = 0; p < N_BEAM; p++) ctl_expect_tags(p, t - 30, t + 3, "map change with a swap");
  ctl_expect_level(0, t - 1, 0, level[0], "beam 0 before the swap");
  if (N_BEAM >= 2) begin
    ctl_expect_level(1, t, 0, 16 * 2500, "beam 0 after the swap on port 1");
    ctl_expect_level(0, t, 1, level[1], "beam 1 after the map change on port 0");
    ctl_expect_level(1, t - 1, 1, level[1], "beam 1 before the map change on port 1");
  end
  level[0] = 16 * 2500;
  ctl_wait_now(t - CTL_A + CTL_GUARD_LEN + 4);
  ctl_expect_shadow(0, CTL_FREE, "after the guard");

  // Four single-beam swaps and two NCO loads of one beam at one timestamp
  for (int b = 0; b < N_BEAM; b++) begin
    level_new[b] = 16 * 1500 * (b + 1);
    ctl_write_shadow(b, 0, {18'd0, 18'(1500 * (b + 1))}, 0);
  end
  ctl_wr(CTL_REG_SHADOW_CTRL, CTL_BEAMS);
  ctl_clear_status();
  t = ts_now_model() + 800;
  for (int b = 0; b < N_BEAM; b++)
    ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1 << b, 32'd0, CTL_REASON_NONE, b + 1);
  for (int b = 0; b < N_BEAM; b++) ctl_expect_shadow(b, CTL_QUEUED, "after four swaps");
  ctl_command(CTL_KIND_NCO, N_BEAM - 1, 0, t, 32'h1000_0000, 32'd0, CTL_REASON_NONE, N_BEAM + 1);
  ctl_command(CTL_KIND_NCO, N_BEAM - 1, 0, t, 32'h2000_0000, 32'd0, CTL_REASON_NONE, N_BEAM + 2);
  ctl_wait_now(t - CTL_A + 2);
  for (int b = 0; b < N_BEAM; b++) ctl_master[b] = 1 - ctl_master[b];
  for (int b = 0; b < N_BEAM; b++) ctl_expect_shadow(b, CTL_GUARD, "after four swaps applied");
  ctl_expect_status(32'd1 << CTL_IRQ_SWAP_DONE, CTL_IRQ_SEQ, "after four swaps applied");
  ctl_expect(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), 32'h2000_0000, '1,
             "NCO_FREQ, later wins");
  ctl_wait_tag_out(t + 20);
  for (int p = 0; p < N_BEAM; p++) begin
    data = map_swapped;
    ctl_expect_level(p, t - 1, int'(data[2*p+:2]), level[data[2*p+:2]], "before four swaps");
    ctl_expect_level(p, t, int'(data[2*p+:2]), level_new[data[2*p+:2]], "after four swaps");
    ctl_expect_tags(p, t - 10, t + 10, "four swaps");
  end

  // The port of the loaded beam turns by the later load's step, -45 degrees a sample from T on
  for (int p = 0; p < N_BEAM; p++) begin
    if (map_swapped[2*p+:2] == 2'(N_BEAM - 1)) begin
      k = ctl_rec_find(p, t);
      step = (k > 0) ? ctl_phase_step(p, k) : 0.0;
      $display("[%0d] ctl: port %0d phase step into tag %0h is %0.2f degrees", cyc_now(), p, t,
               step);
      if (k <= 0 || step > 1.0 || step < -1.0)
        $error("ctl: phase step %0.2f into tag %0h, expected 0 before the load", step, t);
      for (int n = 1; n < 10; n++) begin
        k = ctl_rec_find(p, t + n);
        step = (k > 0) ? ctl_phase_step(p, k) : 0.0;
        if (k <= 0 || step > -44.0 || step < -46.0)
          $error("ctl: phase step %0.2f at tag %0h, expected -45 for the later load", step, t + n);
      end
    end
  end
  ctl_wait_now(t - CTL_A + CTL_GUARD_LEN + 4);
  for (int b = 0; b < N_BEAM; b++) ctl_expect_shadow(b, CTL_FREE, "after the guard");

  // A map change and a swap on random samples, checked against the model
  elem_random(100);
  ctl_write_shadow(0, 1, '0, 10);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  t = ts_now_model() + 500;
  ctl_command(CTL_KIND_MAP, 0, 0, t, map_rot, 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0, CTL_REASON_NONE, 2);
  ctl_wait_tag_out(t + 4);
  ctl_master[0] = 1 - ctl_master[0];
  ctl_expect_map_switch(t, map_swapped, map_rot, "map change with a swap on random samples");
  for (int p = 0; p < N_BEAM; p++) ctl_expect_tags(p, t - 20, t + 3, "random samples");
  wait_cycles(100);
endtask

// Shadow rules

task automatic ctl_test_shadow();
  logic [63:0] t;
  int shadow;
  int active;
  int other;

  other = (N_BEAM >= 2) ? 1 : 0;
  ctl_bringup(1, 10);
  elem_random(90);
  expect_outputs_per_valid(1);
  ctl_clear_status();
  shadow = 1 - ctl_master[0];
  active = ctl_master[0];
  ctl_write_shadow(0, 1, '0, 10);

  // Swap of a free shadow is refused
  ctl_command(CTL_KIND_SWAP, 0, 1, 64'd0, 32'd1, 32'd0, CTL_REASON_SWAP, 0);
  ctl_expect_status(32'd1 << CTL_IRQ_SWAP_REFUSED, CTL_IRQ_SEQ, "after a refused swap");
  ctl_expect_shadow(0, CTL_FREE, "after a refused swap");

  // Writes to a free shadow succeed, to the active bank fail
  ctl_wr(ctl_coef_reg(shadow, 0, N_ELEM - 1, N_TAP - 1, 0), 32'h0002_1234);
  ctl_expect(ctl_coef_reg(shadow, 0, N_ELEM - 1, N_TAP - 1, 0), 32'h0002_1234, '1, "free shadow");
  ctl_coef[shadow][0][N_ELEM-1][N_TAP-1][17:0] = 18'h2_1234;
  ctl_wr(ctl_coef_reg(shadow, 0, 0, 0, 1), 32'hFFFF_FFFF);
  ctl_expect(ctl_coef_reg(shadow, 0, 0, 0, 1), 32'h0003_FFFF, '1, "reserved bits of a coefficient");
  ctl_coef[shadow][0][0][0][35:18] = 18'h3_FFFF;
  ctl_wr(ctl_beam_reg(0, shadow ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd11);
  ctl_shift[shadow][0] = 32'd11;
  ctl_wr(ctl_coef_reg(active, 0, 0, 0, 0), 32'h0000_0777, CTL_SLVERR);
  ctl_expect(ctl_coef_reg(active, 0, 0, 0, 0), {14'd0, ctl_coef[active][0][0][0][17:0]}, '1,
             "active bank after a refused write");
  ctl_wr(ctl_beam_reg(0, active ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd3, CTL_SLVERR);
  ctl_expect(ctl_beam_reg(0, active ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), ctl_shift[active][0], '1,
             "active shift after a refused write");

  // Ready: writes refused, READY again refused, DISCARD back to free
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  ctl_expect_shadow(0, CTL_READY, "after READY");
  ctl_expect(CTL_REG_SHADOW_CTRL, 32'd0, '1, "SHADOW_CTRL reads 0");
  ctl_wr(ctl_coef_reg(shadow, 0, 0, 0, 0), 32'h0000_0555, CTL_SLVERR);
  ctl_wr(ctl_beam_reg(0, shadow ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd2, CTL_SLVERR);
  ctl_expect(ctl_coef_reg(shadow, 0, 0, 0, 0), {14'd0, ctl_coef[shadow][0][0][0][17:0]}, '1,
             "ready shadow after a refused write");
  ctl_expect(ctl_beam_reg(0, shadow ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd11, '1,
             "ready shadow shift after a refused write");
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1, CTL_SLVERR);
  ctl_expect_shadow(0, CTL_READY, "after READY on a ready shadow");
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h100);
  ctl_expect_shadow(0, CTL_FREE, "after DISCARD");
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h100, CTL_SLVERR);
  ctl_expect_shadow(0, CTL_FREE, "after DISCARD on a free shadow");
  ctl_wr(ctl_coef_reg(shadow, 0, 1, 0, 0), 32'h0000_0042);
  ctl_coef[shadow][0][1][0][17:0] = 18'h42;

  // A swap of a ready and a free beam is refused and leaves the ready one ready
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  if (N_BEAM >= 2) begin
    ctl_command(CTL_KIND_SWAP, 0, 1, 64'd0, 32'd1 | (32'd1 << other), 32'd0, CTL_REASON_SWAP, 0);
    ctl_expect_shadow(0, CTL_READY, "after a refused two-beam swap");
    ctl_expect_shadow(other, CTL_FREE, "after a refused two-beam swap");
  end

  // Queued: writes, READY and DISCARD refused
  t = ts_now_model() + 600;
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0, CTL_REASON_NONE, 1);
  ctl_expect_shadow(0, CTL_QUEUED, "after the swap was queued");
  ctl_wr(ctl_coef_reg(shadow, 0, 0, 0, 0), 32'h0000_0555, CTL_SLVERR);
  ctl_wr(ctl_beam_reg(0, shadow ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd2, CTL_SLVERR);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h100, CTL_SLVERR);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h1, CTL_SLVERR);
  ctl_expect_shadow(0, CTL_QUEUED, "after refused writes to a queued shadow");
  ctl_expect(ctl_coef_reg(shadow, 0, 0, 0, 0), {14'd0, ctl_coef[shadow][0][0][0][17:0]}, '1,
             "queued shadow after a refused write");
  ctl_command(CTL_KIND_SWAP, 0, 0, t + 5, 32'd1, 32'd0, CTL_REASON_SWAP, 1);

  // Guard: both banks refuse writes, all of them inside the guard, and reads succeed
  ctl_cmd_load(CTL_KIND_SWAP, 0, 1, 64'd0, 32'd1, 32'd0);
  ctl_wait_now(t - CTL_A + 2);
  ctl_master[0] = 1 - ctl_master[0];
  ctl_expect_shadow(0, CTL_GUARD, "after the swap applied");
  for (int bank = 0; bank < 2; bank++) begin
    ctl_wr(ctl_coef_reg(bank, 0, 0, 0, 1), 32'h0000_0666, CTL_SLVERR);
    ctl_wr(ctl_beam_reg(0, bank ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd4, CTL_SLVERR);
  end
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h1, CTL_SLVERR);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h100, CTL_SLVERR);
  ctl_cmd_push(CTL_REASON_SWAP, 0);
  if (ctl_now_at(longint'(b_last_cyc)) >= t - CTL_A + CTL_GUARD_LEN)
    $error("[%0d] ctl: writes meant for the guard ran past it", cyc_now());
  for (int bank = 0; bank < 2; bank++) begin
    ctl_expect(ctl_coef_reg(bank, 0, 0, 0, 1), {14'd0, ctl_coef[bank][0][0][0][35:18]}, '1,
               "bank in guard after a refused write");
    ctl_expect(ctl_beam_reg(0, bank ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), ctl_shift[bank][0], '1,
               "shift in guard after a refused write");
  end
  ctl_expect_status(32'd1 << CTL_IRQ_SWAP_DONE, 32'd1 << CTL_IRQ_SWAP_DONE, "after the swap");

  // Free again after the guard: the old active bank takes writes
  ctl_wait_now(t - CTL_A + CTL_GUARD_LEN + 4);
  ctl_expect_shadow(0, CTL_FREE, "after the guard");
  ctl_wr(ctl_coef_reg(active, 0, 0, 0, 0), 32'h0000_0777);
  ctl_coef[active][0][0][0][17:0] = 18'h777;
  ctl_expect(ctl_coef_reg(active, 0, 0, 0, 0), 32'h0000_0777, '1, "freed shadow");
  ctl_wr(ctl_beam_reg(0, active ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd9);
  ctl_expect(ctl_beam_reg(0, active ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), 32'd9, '1,
             "freed shadow shift");
  ctl_wr(ctl_coef_reg(shadow, 0, 0, 0, 0), 32'h0000_0555, CTL_SLVERR);
  wait_cycles(100);
endtask

// SHADOW_CTRL bits judged one by one; a bit that does not apply is ignored and the
// write gets SLVERR, the others act
task automatic ctl_test_shadow_bits();
  int other;
  other = (N_BEAM >= 2) ? 1 : 0;
  elem_idle();

  // Bits of beams beyond the build are reserved
  if (N_BEAM < 4) begin
    ctl_wr(CTL_REG_SHADOW_CTRL, 32'h101 << N_BEAM);
    ctl_expect(CTL_REG_SHADOW_STATE, 32'd0, '1, "SHADOW_STATE after reserved SHADOW_CTRL bits");
  end

  // READY of a free and a ready beam
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 << other);
  ctl_expect_shadow(other, CTL_READY, "after READY");
  if (N_BEAM >= 2) begin
    ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 | (32'd1 << other), CTL_SLVERR);
    ctl_expect_shadow(0, CTL_READY, "after READY of a free and a ready beam");
    ctl_expect_shadow(other, CTL_READY, "after READY of a free and a ready beam");
  end

  // DISCARD of a ready and a free beam
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h100 << other);
  ctl_expect_shadow(other, CTL_FREE, "after DISCARD");
  if (N_BEAM >= 2) begin
    ctl_wr(CTL_REG_SHADOW_CTRL, 32'h100 | (32'h100 << other), CTL_SLVERR);
    ctl_expect_shadow(0, CTL_FREE, "after DISCARD of a ready and a free beam");
    ctl_expect_shadow(other, CTL_FREE, "after DISCARD of a ready and a free beam");
  end

  // READY and DISCARD of one free beam in one write: READY applies
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'h101, CTL_SLVERR);
  ctl_expect_shadow(0, CTL_READY, "after READY and DISCARD of a free beam");
  wait_cycles(20);
endtask

// Forward and backward timestamp loads with commands queued

task automatic ctl_test_tsload();
  logic [63:0] load;
  logic [63:0] n;
  logic [63:0] t;
  logic [63:0] value;
  logic [63:0] earlier;
  logic [31:0] cancels;
  longint unsigned frame_cyc;
  longint unsigned load_cyc;
  int other;
  int k;

  other = (N_BEAM >= 2) ? 1 : 0;
  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  ctl_clear_status();
  ctl_wr(CTL_REG_FRAME_LEN, 32'd1000);

  // A frame pulse without a load sets the next boundary
  wait_cycles(5);
  n = ts_now_model();
  pulse_frame_sync();
  ctl_expect64(CTL_REG_FRAME_NEXT_LO, n + 1000, "FRAME_NEXT after a frame pulse");
  ctl_wait_now(n + 1010);
  ctl_expect64(CTL_REG_FRAME_NEXT_LO, n + 2000, "FRAME_NEXT after a boundary");

  for (int pass = 0; pass < 2; pass++) begin
    ctl_clear_status();
    ctl_rd(CTL_REG_CANCEL_CNT, cancels);

    // Commands that the load cancels; the swap shadow goes back to ready
    ctl_write_shadow(other, 1, '0, 10);
    ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 << other);
    t = ts_now_model() + 900;
    ctl_command(CTL_KIND_NCO, 0, 0, t, 32'h0300_0000, 32'd0, CTL_REASON_NONE, 1);
    ctl_command(CTL_KIND_MAP, 0, 0, t + 10, ctl_map_other(), 32'd0, CTL_REASON_NONE, 2);
    ctl_command(CTL_KIND_SWAP, 0, 0, t + 20, 32'd1 << other, 32'd0, CTL_REASON_NONE, 3);

    // Forward over 2^32, then backward by 1000
    load = (pass == 0) ? 64'h0000_0001_0000_0100 + ts_now_model() : ts_now_model() - 64'd1000;
    ctl_wr(CTL_REG_TS_LOAD_LO, load[31:0]);
    ctl_wr(CTL_REG_TS_LOAD_HI, load[63:32]);
    ctl_wr(CTL_REG_CMD, 32'd1);
    ctl_expect(CTL_REG_CMD, 32'd1, '1, "CMD.TS_LOAD_ARM before the load");
    ctl_wr(CTL_REG_CMD, 32'd0);
    ctl_expect(CTL_REG_CMD, 32'd1, '1, "CMD.TS_LOAD_ARM after a zero write");

    // In the second pass a push is judged in the load cycle
    if (pass == 1) begin
      ctl_cmd_load(CTL_KIND_NCO, N_BEAM - 1, 0, load + CTL_D_LOAD + CTL_D_MIN, 32'h0500_0000,
                   32'd0);
    end

    // Frame pulse, then another one while the load is pending
    wait_cycles(3);
    frame_cyc = cyc_now();
    n = ts_now_model();
    load_cyc = frame_cyc + CTL_D_LOAD;
    pulse_frame_sync();
    wait_cycles(4);
    pulse_frame_sync();
    if (pass == 1) begin
      ctl_cmd_push(CTL_REASON_NONE, -1, ctl_push_start(load_cyc));
      if (ctl_judge_cyc != load_cyc)
        $error(
            "[%0d] ctl: push judged in cycle %0d, the load is in cycle %0d",
            cyc_now(),
            ctl_judge_cyc,
            load_cyc
        );
      if (ctl_judge_now != load + CTL_D_LOAD)
        $error(
            "[%0d] ctl: push in the load cycle judged at %0h, expected %0h",
            cyc_now(),
            ctl_judge_now,
            load + CTL_D_LOAD
        );
    end
    ctl_wait_until(load_cyc + CTL_L_RX + 8, "wait for the load");
    $display("[%0d] ctl: load of %0h from the frame pulse at %0h", cyc_now(), load, n);

    // Tags step from n + 16 to TS_LOAD + 17 in consecutive cycles
    for (int p = 0; p < N_BEAM; p++) begin
      k = ctl_rec_find(p, n + CTL_D_LOAD - 1);
      if (k < 0 || k + 1 >= ctl_rec_n[p] || ctl_rec_tag[p][k+1] !== load + CTL_D_LOAD ||
          ctl_rec_cyc[p][k+1] != load_cyc + CTL_L_RX || ctl_rec_cyc[p][k] != load_cyc + CTL_L_RX - 1)
        $error(
            "[%0d] ctl: port %0d tags around the load: %0h then %0h in cycle %0d",
            cyc_now(),
            p,
            k >= 0 ? ctl_rec_tag[p][k] : '1,
            (k >= 0 && k + 1 < ctl_rec_n[p]) ? ctl_rec_tag[p][k+1] : '1,
            (k >= 0 && k + 1 < ctl_rec_n[p]) ? ctl_rec_cyc[p][k+1] : 0
        );
    end

    // State after the load
    ctl_expect_status((32'd1 << CTL_IRQ_TS_LOADED) | (32'd1 << CTL_IRQ_CANCEL), CTL_IRQ_SEQ,
                      "after the load");
    ctl_expect(CTL_REG_CANCEL_CNT, cancels + 3, '1, "CANCEL_CNT after the load");
    ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue after the load");
    ctl_expect(CTL_REG_CMD, 32'd0, '1, "CMD.TS_LOAD_ARM after the load");
    ctl_expect_shadow(other, CTL_READY, "swap cancelled by the load");
    ctl_expect64(CTL_REG_FRAME_NEXT_LO, load + 1000, "FRAME_NEXT after the load");
    earlier = ts_now_model();
    ctl_rd64(CTL_REG_TS_NOW_LO, value);
    if (value < earlier || value > ts_now_model())
      $error("[%0d] ctl: TS_NOW %0h outside %0h to %0h", cyc_now(), value, earlier, ts_now_model());

    // Cancelled commands never land, even where the new base reaches their timestamps
    ctl_wait_now((pass == 0) ? load + 1000 + 40 : t + 60);
    ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_FREQ), 32'd0, '1, "NCO_FREQ, load cancelled");
    ctl_expect(CTL_REG_BEAM_MAP, ctl_map_identity(), '1, "BEAM_MAP, map change cancelled");
    ctl_expect_shadow(other, CTL_READY, "long after the load");
    if (pass == 1)
      ctl_expect(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), 32'h0500_0000, '1,
                 "NCO_FREQ of the load judged in the load cycle");

    // The new base takes commands
    ctl_command(CTL_KIND_SWAP, 0, 0, ts_now_model() + 100, 32'd1 << other, 32'd0, CTL_REASON_NONE,
                1);
    ctl_wait_now(ctl_ins_t - CTL_A + 2);
    ctl_master[other] = 1 - ctl_master[other];
    ctl_expect_shadow(other, CTL_GUARD, "swap in the new base");
    ctl_wait_now(ctl_ins_t - CTL_A + CTL_GUARD_LEN + 4);
  end

  // Tags of every port run on without a gap apart from the loads
  for (int p = 0; p < N_BEAM; p++)
    if (ctl_rec_n[p] < 2000) $error("ctl: port %0d only %0d outputs", p, ctl_rec_n[p]);
endtask

// A load armed during the apply lead

task automatic ctl_test_tsload_lead();
  logic [63:0] t;
  logic [63:0] load;
  logic [31:0] map_id;
  logic [31:0] map_other;
  longint unsigned frame_cyc;
  int k;

  map_id = ctl_map_identity();
  map_other = ctl_map_other();
  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  ctl_clear_status();

  // A map change for T, then one for T + 5 and a load for T + 3 that fall inside the pending load
  t = ts_now_model() + 600;
  ctl_command(CTL_KIND_MAP, 0, 0, t, map_other, 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_MAP, 0, 0, t + 5, map_id, 32'd0, CTL_REASON_NONE, 2);
  ctl_command(CTL_KIND_NCO, 0, 0, t + 3, 32'h0400_0000, 32'd0, CTL_REASON_NONE, 3);
  load = 64'h0000_0000_0010_0000;
  ctl_wr(CTL_REG_TS_LOAD_LO, load[31:0]);
  ctl_wr(CTL_REG_TS_LOAD_HI, load[63:32]);
  ctl_wr(CTL_REG_CMD, 32'd1);

  // Frame pulse at now = T - 15, one cycle after the first change applied
  ctl_wait_now(t - 15);
  frame_cyc = cyc_now();
  pulse_frame_sync();
  ctl_wait_until(frame_cyc + CTL_D_LOAD + CTL_L_RX + 10, "wait for the load");

  // The change lands on T in the old base and stays; the later ones are cancelled
  ctl_expect_map_switch(t, map_id, map_other, "map change during the apply lead");
  for (int p = 0; p < N_BEAM; p++) begin
    k = ctl_rec_find(p, t + 1);
    if (k < 0 || k + 1 >= ctl_rec_n[p] || ctl_rec_tag[p][k+1] !== load + CTL_D_LOAD)
      $error(
          "[%0d] ctl: port %0d tag after %0h is not %0h", cyc_now(), p, t + 1, load + CTL_D_LOAD
      );
    else if (map_other[8+p] && ctl_rec_tid[p][k+1][7:0] !== 8'(map_other[2*p+:2]))
      $error(
          "[%0d] ctl: port %0d first tag of the new base shows beam %0d",
          cyc_now(),
          p,
          ctl_rec_tid[p][k+1][7:0]
      );
  end
  ctl_expect(CTL_REG_BEAM_MAP, map_other, '1, "BEAM_MAP after the load");
  ctl_expect(CTL_REG_CANCEL_CNT, 32'd2, '1, "CANCEL_CNT after the load");
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue after the load");
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_FREQ), 32'd0, '1, "NCO_FREQ, load cancelled");
  ctl_expect_status((32'd1 << CTL_IRQ_TS_LOADED) | (32'd1 << CTL_IRQ_CANCEL), CTL_IRQ_SEQ,
                    "after the load");
  wait_cycles(200);
endtask

// rst_n in mid traffic across a swap, an NCO load and a map change

task automatic ctl_test_rst_n(input bit check_initial, input int low_cycles = 7,
                              input bit soft_first = 0);
  logic [63:0] t;
  logic [31:0] data;
  logic [1:0] wresp;
  logic [1:0] rresp;
  longint unsigned high_cyc;
  int k;

  if (check_initial) ctl_expect_reset_values("initial reset");

  // Bank 1 active, bank 0 zero, so either reading of the banks after rst_n agrees
  ctl_bringup(1, 10);

  // Run each soft reset to its end first
  if (soft_first) begin
    for (int r = 0; r < 3; r++) begin
      ctl_wr(CTL_REG_RESET, 32'd1 << r);
      wait_cycles(CTL_RST_LEN + CTL_L_RX + 8);
    end
    ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET before rst_n");
    $display("[%0d] ctl: receive, transmit and control-plane resets done", cyc_now());
  end
  for (int b = 0; b < N_BEAM; b++) ctl_write_shadow(b, 2, '0, 0);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();

  // Commands that rst_n must drop
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  t = ts_now_model() + 400;
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_NCO, N_BEAM - 1, 0, t - 10, 32'h0700_0000, 32'd0, CTL_REASON_NONE, 2);
  ctl_command(CTL_KIND_MAP, 0, 0, t + 10, ctl_map_other(), 32'd0, CTL_REASON_NONE, 3);
  ctl_wr(CTL_REG_CMD_ARG1, 32'hDEAD_BEEF);
  ctl_wr(CTL_REG_INT_FORCE, 32'h0000_0F00);
  ctl_wr(CTL_REG_INT_SIG_EN, 32'h0000_0100);
  wait_cycles(60);

  // rst_n, and a write and a read in the first cycle after it; samples stay below full scale
  // from here so the ingest counters keep their reset value
  elem_const({16'd300, 16'hFF00});
  drive_rst_n(low_cycles);
  high_cyc = cyc_now();
  ctl_nav_low = '{high_cyc, high_cyc};
  ctl_nav_high = '{high_cyc + 1, high_cyc + 30};
  for (int b = 0; b < N_BEAM; b++) begin
    ctl_master[b] = 0;
    ctl_shift[0][b] = CTL_SHIFT_RESET;
    ctl_shift[1][b] = CTL_SHIFT_RESET;
  end
  axil_write_read_same_cycle(CTL_REG_CMD_ARG0, 32'h5A5A_0001, 4'hF, wresp, CTL_REG_RESET, data,
                             rresp);
  $display("[%0d] ctl: rst_n high from cycle %0d, write and read done in %0d and %0d", cyc_now(),
           high_cyc, b_last_cyc, r_last_cyc);
  if (wresp !== CTL_OKAY || rresp !== CTL_OKAY)
    $error(
        "[%0d] ctl: responses %0d and %0d in the first cycle after rst_n", cyc_now(), wresp, rresp
    );
  if (longint'(r_last_cyc) <= longint'(high_cyc) + CTL_RST_LEN - 1 && data !== 32'h3)
    $error("[%0d] ctl: RESET %08h during the reset after rst_n, expected 3", r_last_cyc, data);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h5A5A_0001, '1, "write in the first cycle after rst_n");
  ctl_wait_until(high_cyc + CTL_RST_LEN + 2, "reset end");
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET after the reset that follows rst_n");
  ctl_wr(CTL_REG_CMD_ARG0, 32'd0);
  ctl_expect_reset_values("after rst_n");
  if (ctl_irq_at(cyc_now() - 2) !== 1'b0) $error("[%0d] ctl: irq high after rst_n", cyc_now());

  // Nothing queued before rst_n lands
  ctl_wait_now(t + 40);
  ctl_expect(CTL_REG_BEAM_MAP, ctl_map_identity(), '1, "BEAM_MAP after rst_n");
  ctl_expect(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), 32'd0, '1, "NCO_FREQ after rst_n");
  ctl_expect(CTL_REG_SHADOW_STATE, 32'd0, '1, "SHADOW_STATE after rst_n");

  // First output after rst_n is the sample presented at now = RST_LEN
  for (int p = 0; p < N_BEAM; p++) begin
    k = -1;
    for (int n = 0; n < ctl_rec_n[p]; n++) begin
      if (ctl_rec_cyc[p][n] > high_cyc) begin
        k = n;
        break;
      end
    end
    if (k < 0 || ctl_rec_tag[p][k] !== 64'(CTL_RST_LEN) ||
        ctl_rec_cyc[p][k] != high_cyc + CTL_RST_LEN + CTL_L_RX)
      $error(
          "[%0d] ctl: port %0d first output after rst_n tag %0h cycle %0d, expected %0h in %0d",
          cyc_now(),
          p,
          k >= 0 ? ctl_rec_tag[p][k] : '1,
          k >= 0 ? ctl_rec_cyc[p][k] : 0,
          CTL_RST_LEN,
          high_cyc + CTL_RST_LEN + CTL_L_RX
      );
  end

  // The block works again: new coefficients swapped in
  for (int b = 0; b < N_BEAM; b++) ctl_write_shadow(b, 1, '0, 10);
  ctl_swap_in(CTL_BEAMS, 0, 100);
  ctl_command(CTL_KIND_NCO, 0, 1, 64'd0, 32'h0080_0000, 32'd0, CTL_REASON_NONE, 1);
  wait_cycles(200);
endtask

// Receive reset

task automatic ctl_test_rst_rx();
  logic [63:0] t;
  logic [31:0] data;
  logic [31:0] fs_before[N_ELEM];
  logic [1:0] wresp;
  logic [1:0] rresp;
  logic [63:0] last_tag;
  logic [63:0] swap_ts;
  longint unsigned start;
  int other;
  int k;

  other = N_BEAM - 1;
  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  ctl_write_shadow(other, 1, '0, 10);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 << other);
  ctl_wr(CTL_REG_TS_LOAD_LO, 32'h0BAD_F00D);
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  wait_cycles(300);
  for (int e = 0; e < N_ELEM; e++) ctl_rd(ctl_elem_reg(e, CTL_ELEM_FS_CNT), fs_before[e]);

  // Commands that land inside and just after the reset
  start = cyc_now() + 400;
  t = ctl_now_at(cyc_now()) + 400;
  ctl_command(CTL_KIND_NCO, 0, 0, t + CTL_A + 4, 32'h0600_0000, 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_MAP, 0, 0, t + CTL_A + 10, ctl_map_other(), 32'd0, CTL_REASON_NONE, 2);
  swap_ts = t + CTL_A + 20;
  ctl_command(CTL_KIND_SWAP, 0, 0, swap_ts, 32'd1 << other, 32'd0, CTL_REASON_NONE, 3);

  // Receive reset in a planned cycle c; the sample in the output register leaves in c, then
  // nothing until c + RST_LEN + L_RX
  ctl_quiet_hits = 0;
  ctl_quiet_lo   = start + 1;
  ctl_quiet_hi   = start + CTL_RST_LEN + CTL_L_RX - 1;
  ctl_wr_at(CTL_REG_RESET, 32'd1, start, "receive reset");
  ctl_expect_reset_bits(3'b001, start, "receive reset");

  // A second write while it runs is ignored
  ctl_wr(CTL_REG_RESET, 32'd1);
  if (longint'(b_last_cyc) > longint'(start) + CTL_RST_LEN - 1)
    $error("[%0d] ctl: second reset write landed after the reset, check not made", b_last_cyc);

  // Access in the first cycle after the reset
  ctl_wait_until(start + CTL_RST_LEN, "first cycle after the reset");
  axil_write_read_same_cycle(CTL_REG_CMD_ARG0, 32'h0000_1234, 4'hF, wresp, CTL_REG_RESET, data,
                             rresp);
  if (wresp !== CTL_OKAY || rresp !== CTL_OKAY || data !== 32'd0)
    $error(
        "[%0d] ctl: first access after the receive reset: responses %0d %0d, RESET %08h",
        cyc_now(),
        wresp,
        rresp,
        data
    );

  // The swap landed just after the reset
  ctl_wait_now(swap_ts - CTL_A + 2);
  ctl_master[other] = 1 - ctl_master[other];
  ctl_expect_shadow(other, CTL_GUARD, "swap across a receive reset");

  // Output resumes with the sample presented at c + RST_LEN
  ctl_wait_until(start + CTL_RST_LEN + CTL_L_RX + 40, "output after the reset");
  if (ctl_quiet_hits != 0)
    $error(
        "[%0d] ctl: %0d outputs in cycles %0d to %0d of the receive reset",
        cyc_now(),
        ctl_quiet_hits,
        ctl_quiet_lo,
        ctl_quiet_hi
    );
  last_tag = ctl_now_at(start - CTL_L_RX);
  for (int p = 0; p < N_BEAM; p++) begin
    k = ctl_rec_find(p, ctl_now_at(start + CTL_RST_LEN));
    if (k < 0 || ctl_rec_cyc[p][k] != start + CTL_RST_LEN + CTL_L_RX)
      $error(
          "[%0d] ctl: port %0d no output in cycle %0d for the first sample after the reset",
          cyc_now(),
          p,
          start + CTL_RST_LEN + CTL_L_RX
      );
    else if (k == 0 || ctl_rec_cyc[p][k-1] != start || ctl_rec_tag[p][k-1] !== last_tag)
      $error(
          "[%0d] ctl: port %0d last output before the reset in cycle %0d, expected %0d",
          cyc_now(),
          p,
          k > 0 ? ctl_rec_cyc[p][k-1] : 0,
          start
      );
  end

  // Beam state, queue and registers carried on
  ctl_expect(CTL_REG_BEAM_MAP, ctl_map_other(), '1, "BEAM_MAP across a receive reset");
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_FREQ), 32'h0600_0000, '1, "NCO across a receive reset");
  ctl_wait_now(swap_ts - CTL_A + CTL_GUARD_LEN + 4);
  ctl_expect_shadow(other, CTL_FREE, "swap across a receive reset, after its guard");
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue across a receive reset");
  ctl_expect(CTL_REG_TS_LOAD_LO, 32'h0BAD_F00D, '1, "register across a receive reset");
  for (int e = 0; e < N_ELEM; e++) begin
    ctl_rd(ctl_elem_reg(e, CTL_ELEM_FS_CNT), data);
    if (data < fs_before[e])
      $error(
          "[%0d] ctl: FS_CNT[%0d] fell from %0d to %0d across a receive reset",
          r_last_cyc,
          e,
          fs_before[e],
          data
      );
  end
  wait_cycles(200);
endtask

// Transmit reset

task automatic ctl_test_rst_tx();
  logic [63:0] t;
  logic [31:0] data;
  logic [1:0] wresp;
  logic [1:0] rresp;
  longint unsigned start;
  int other;

  other = N_BEAM - 1;
  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  ctl_wr(CTL_REG_CTRL, 32'h2);
  ctl_write_shadow(other, 1, '0, 10);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 << other);
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  wait_cycles(100);

  // A map change, an NCO load and a swap that land inside the reset
  start = cyc_now() + 300;
  t = ctl_now_at(cyc_now()) + 300 + CTL_A + 6;
  ctl_command(CTL_KIND_MAP, 0, 0, t, ctl_map_other(), 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_NCO, 0, 0, t - 3, 32'h0280_0000, 32'd0, CTL_REASON_NONE, 2);
  ctl_command(CTL_KIND_SWAP, 0, 0, t + 4, 32'd1 << other, 32'd0, CTL_REASON_NONE, 3);
  ctl_tx_low = '{start, start + CTL_RST_LEN - 1};
  ctl_tx_high = '{start + CTL_RST_LEN, start + CTL_RST_LEN + 50};
  ctl_wr_at(CTL_REG_RESET, 32'd2, start, "transmit reset");
  ctl_expect_reset_bits(3'b010, start, "transmit reset");
  ctl_wr(CTL_REG_RESET, 32'd2);
  ctl_wait_until(start + CTL_RST_LEN, "first cycle after the reset");
  axil_write_read_same_cycle(CTL_REG_CMD_ARG0, 32'h0000_4321, 4'hF, wresp, CTL_REG_RESET, data,
                             rresp);
  if (wresp !== CTL_OKAY || rresp !== CTL_OKAY || data !== 32'd0)
    $error(
        "[%0d] ctl: first access after the transmit reset: responses %0d %0d, RESET %08h",
        cyc_now(),
        wresp,
        rresp,
        data
    );

  // Receive output ran on and the change landed on its sample
  ctl_wait_tag_out(t + 40);
  ctl_expect_map_switch(t, ctl_map_identity(), ctl_map_other(), "map change in a transmit reset");
  for (int p = 0; p < N_BEAM; p++)
    ctl_expect_tags(p, ctl_now_at(start - 40), ctl_now_at(start + 60), "transmit reset");
  ctl_expect(CTL_REG_CTRL, 32'h2, '1, "CTRL across a transmit reset");
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_NCO_FREQ), 32'h0280_0000, '1, "NCO across a transmit reset");
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue across a transmit reset");
  ctl_master[other] = 1 - ctl_master[other];
  ctl_wait_now(t + 4 - CTL_A + CTL_GUARD_LEN + 4);
  ctl_expect_shadow(other, CTL_FREE, "swap across a transmit reset");
  wait_cycles(100);
endtask

// Control-plane reset with a queued swap

task automatic ctl_test_rst_ctl();
  logic [63:0] t;
  logic [31:0] cancels;
  logic [31:0] freq_before;
  logic [1:0] wresp;
  longint unsigned start;
  logic [63:0] guard_apply;
  int ready_beam;
  int guard_beam;
  int state[4];

  ready_beam = (N_BEAM >= 2) ? 1 : -1;
  guard_beam = (N_BEAM >= 3) ? 2 : -1;
  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  ctl_clear_status();
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  ctl_rd(CTL_REG_CANCEL_CNT, cancels);
  ctl_rd(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), freq_before);

  // Beam 0 queued, the second beam ready, the third in its guard
  for (int b = 0; b < N_BEAM && b < 3; b++) ctl_write_shadow(b, 1, '0, 10);
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  t = ts_now_model() + 800;
  ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0, CTL_REASON_NONE, 1);
  ctl_command(CTL_KIND_NCO, N_BEAM - 1, 0, t, 32'h0900_0000, 32'd0, CTL_REASON_NONE, 2);
  ctl_command(CTL_KIND_MAP, 0, 0, t, ctl_map_other(), 32'd0, CTL_REASON_NONE, 3);
  if (ready_beam >= 0) ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 << ready_beam);
  guard_apply = '0;
  if (guard_beam >= 0) begin
    ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1 << guard_beam);
    ctl_command(CTL_KIND_SWAP, 0, 1, 64'd0, 32'd1 << guard_beam, 32'd0, CTL_REASON_NONE, 4);
    guard_apply = ctl_ins_t - CTL_A;
    ctl_wait_now(guard_apply + 1);
    ctl_master[guard_beam] = 1 - ctl_master[guard_beam];
  end

  // Control-plane reset: queued and ready shadows free, the guard stays
  start = cyc_now() + 8;
  ctl_nav_low = '{start, start + CTL_RST_LEN - 1};
  ctl_nav_high = '{start + CTL_RST_LEN, start + CTL_RST_LEN + 50};
  ctl_wr_at(CTL_REG_RESET, 32'd4, start, "control-plane reset");
  for (int b = 0; b < 4; b++) state[b] = -1;
  state[0] = CTL_FREE;
  if (ready_beam >= 0) state[ready_beam] = CTL_FREE;
  if (guard_beam >= 0) state[guard_beam] = CTL_GUARD;
  ctl_expect_shadows(state, "after the control-plane reset");
  if (guard_beam >= 0 && ctl_now_at(longint'(r_last_cyc)) >= guard_apply + CTL_GUARD_LEN)
    $error("[%0d] ctl: guard ended before it could be read", cyc_now());
  ctl_expect_reset_bits(3'b100, start, "control-plane reset");

  // A coefficient write to the freed shadow in the first cycle after the reset
  ctl_wait_until(start + CTL_RST_LEN, "first cycle after the reset");
  axil_write(ctl_coef_reg(1 - ctl_master[0], 0, 0, 0, 0), 32'h0000_0321, 4'hF, wresp);
  if (wresp !== CTL_OKAY)
    $error("[%0d] ctl: coefficient write after the control-plane reset got %0d", b_last_cyc, wresp);
  ctl_coef[1-ctl_master[0]][0][0][0][17:0] = 18'h321;
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET after the control-plane reset");
  ctl_expect(CTL_REG_CANCEL_CNT, cancels + 3, '1, "CANCEL_CNT after the control-plane reset");
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, 32'h1F, "queue after the control-plane reset");
  ctl_expect_status(32'd1 << CTL_IRQ_CANCEL, 32'd1 << CTL_IRQ_CANCEL, "after the reset");

  // The cancelled commands never land
  ctl_wait_now(t + 40);
  ctl_expect(CTL_REG_BEAM_MAP, ctl_map_identity(), '1, "BEAM_MAP, change cancelled");
  ctl_expect(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_NCO_FREQ), freq_before, '1, "NCO_FREQ kept");
  ctl_expect_shadow(0, CTL_FREE, "long after the control-plane reset");
  if (guard_beam >= 0) ctl_expect_shadow(guard_beam, CTL_FREE, "guard ended");

  // The shadow takes a new bank and a new swap
  ctl_write_shadow(0, 1, '0, 9);
  ctl_swap_in(32'd1, 0, 100);
  wait_cycles(100);
endtask

// A soft reset written again in the cycles around the end of the first one

function automatic bit ctl_reset_expected(longint unsigned x, longint unsigned start,
                                          longint unsigned again, bit taken);
  if (x >= start && x <= start + CTL_RST_LEN - 1) return 1;
  return taken && x >= again && x <= again + CTL_RST_LEN - 1;
endfunction

// One write of a reset bit in cycle c, and a second in c + gap unless gap is 0. RESET is read
// every eight cycles from x0 on, shifted by phase.
task automatic ctl_rst_again_case(input int r, input int gap, input int phase,
                                  ref bit sampled[80]);
  logic [31:0] data;
  logic [31:0] expected;
  longint unsigned start;
  longint unsigned again;
  longint unsigned last;
  longint unsigned x;
  longint unsigned x0;
  bit ports;
  bit taken;
  int k;
  string what;

  what  = $sformatf("reset %0d written again %0d cycles later, phase %0d", r, gap, phase);
  if (gap == 0) what = $sformatf("reset %0d written once, phase %0d", r, phase);
  start = cyc_now() + 40;
  again = start + gap;
  taken = gap >= CTL_RST_LEN;
  last  = taken ? again : start;
  ports = phase == 0;

  // Plan the port checks of this reset, once for each gap
  if (ports && r == 0) begin
    ctl_quiet_hits = 0;
    ctl_quiet_lo   = start + 1;
    ctl_quiet_hi   = last + CTL_RST_LEN + CTL_L_RX - 1;
  end else if (ports && r == 1) begin
    ctl_tx_low  = '{start, last + CTL_RST_LEN - 1};
    ctl_tx_high = '{last + CTL_RST_LEN, last + CTL_RST_LEN + 30};
    if (gap > CTL_RST_LEN) ctl_tx_gap = '{start + CTL_RST_LEN, again - 1};
  end else if (ports && r == 2) begin
    ctl_nav_low  = '{start, last + CTL_RST_LEN - 1};
    ctl_nav_high = '{last + CTL_RST_LEN, last + CTL_RST_LEN + 30};
    if (gap > CTL_RST_LEN) ctl_nav_gap = '{start + CTL_RST_LEN, again - 1};
  end

  // Write the bit once or twice
  ctl_wr_at(CTL_REG_RESET, 32'd1 << r, start, {what, ", first write"});
  if (gap > 0) ctl_wr_at(CTL_REG_RESET, 32'd1 << r, again, {what, ", second write"});

  // Read RESET only after the last write, because a read that meets a write can delay it.
  // Each value is judged at the cycle it shows.
  x0 = (gap == 0) ? start + CTL_RST_LEN - 1 : again + 4;
  for (int j = 0; j < 4; j++) begin
    ctl_rd_timed(CTL_REG_RESET, data, x0 + 3 + longint'(phase + 8 * j));
    x = longint'(r_last_cyc) - 3;
    expected = 32'(ctl_reset_expected(x, start, again, taken)) << r;
    if (x >= start && x < start + 80) sampled[x-start] = 1;
    if (data !== expected)
      $error(
          "[%0d] ctl: %s: RESET %08h in cycle c + %0d (c = %0d), expected %08h",
          r_last_cyc,
          what,
          data,
          x - start,
          start,
          expected
      );
  end
  ctl_wait_until(last + CTL_RST_LEN + CTL_L_RX + 40, "end of the resets");

  // Receive output stops and resumes with the first sample after the last reset
  if (ports && r == 0) begin
    if (ctl_quiet_hits != 0)
      $error(
          "[%0d] ctl: %s: %0d outputs in cycles %0d to %0d",
          cyc_now(),
          what,
          ctl_quiet_hits,
          ctl_quiet_lo,
          ctl_quiet_hi
      );
    for (int p = 0; p < N_BEAM; p++) begin
      k = ctl_rec_find(p, ctl_now_at(last + CTL_RST_LEN));
      if (k < 0 || ctl_rec_cyc[p][k] != last + CTL_RST_LEN + CTL_L_RX)
        $error(
            "[%0d] ctl: %s: port %0d first output after the reset in cycle %0d, expected %0d",
            cyc_now(),
            what,
            p,
            k >= 0 ? ctl_rec_cyc[p][k] : 0,
            last + CTL_RST_LEN + CTL_L_RX
        );
    end
    ctl_quiet_lo = 1;
    ctl_quiet_hi = 0;
  end
  ctl_tx_low   = '{1, 0};
  ctl_tx_high  = '{1, 0};
  ctl_nav_low  = '{1, 0};
  ctl_nav_high = '{1, 0};
  ctl_tx_gap   = '{1, 0};
  ctl_nav_gap  = '{1, 0};
  $display("[%0d] ctl: %s, %s", cyc_now(), what, taken ? "second reset run" : "one reset run");
endtask

task automatic ctl_test_rst_again();
  int gaps[4] = '{0, CTL_RST_LEN - 1, CTL_RST_LEN, CTL_RST_LEN + 1};
  int kinds[3] = '{1, 2, 0};
  int needed[$];
  bit sampled[80];

  ctl_bringup(1, 10);
  elem_random(100);
  expect_outputs_per_valid(1);
  ctl_rec_start();
  ctl_wr(CTL_REG_CTRL, 32'h2);
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  if (ctl_read_lat < 0) ctl_learn_read_lat();
  wait_cycles(100);

  // Transmit, control-plane and receive resets, the receive one last because its output
  // errors are the most numerous
  foreach (kinds[n]) begin
    foreach (gaps[g]) begin
      sampled = '{default: 0};
      for (int phase = 0; phase < 8; phase++) ctl_rst_again_case(kinds[n], gaps[g], phase, sampled);

      // Make sure the cycles around the end of the last reset were read
      if (gaps[g] == 0) needed = '{CTL_RST_LEN - 1, CTL_RST_LEN};
      else if (gaps[g] < CTL_RST_LEN) needed = '{gaps[g] + 4};
      else needed = '{gaps[g] + CTL_RST_LEN - 1, gaps[g] + CTL_RST_LEN};
      foreach (needed[i])
        if (!sampled[needed[i]])
          $error(
              "[%0d] ctl: reset %0d, second write after %0d cycles: RESET never read in c + %0d",
              cyc_now(),
              kinds[n],
              gaps[g],
              needed[i]
          );
    end
  end
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET after the last reset");
  wait_cycles(100);
endtask

// Check CTRL, whose TX_EN takes transmit samples and flags an idle modem as underflow
task automatic ctl_check_ctrl();
  ctl_clear_status();
  ctl_wr(CTL_REG_CTRL, 32'hFFFF_FFFF);
  ctl_expect(CTL_REG_CTRL, 32'h6, '1, "CTRL ones");
  if (s_tx_tready !== '1)
    $error("[%0d] ctl: s_tx_tready %b with TX_EN set", cyc_now(), s_tx_tready);
  ctl_expect_status(32'd1 << CTL_IRQ_TX_UNDERFLOW, 32'd1 << CTL_IRQ_TX_UNDERFLOW,
                    "with TX_EN set and no transmit sample");
  ctl_wr(CTL_REG_CTRL, 32'd0);
  ctl_expect(CTL_REG_CTRL, 32'd0, '1, "CTRL zeros");
  if (s_tx_tready !== '0)
    $error("[%0d] ctl: s_tx_tready %b with TX_EN clear", cyc_now(), s_tx_tready);
  ctl_clear_status();
  ctl_expect_status(32'd0, '1, "with TX_EN clear");
endtask

// Check the refused TRAIN_CFG values and keep EN clear, because EN starts the manual window timer
task automatic ctl_check_train_cfg(input logic [15:0] addr, input string name);
  ctl_wr(addr, 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_wr(addr, 32'd0, CTL_SLVERR);
  ctl_wr(addr, 32'h0004_0101, CTL_SLVERR);
  ctl_wr(addr, 32'h0003_0100, CTL_SLVERR);
  ctl_wr(addr, 32'd0, CTL_SLVERR, 4'b0100);
  ctl_expect(addr, CTL_TRAIN_CFG_RESET, '1, {name, " after refused values"});

  // Largest fields, reserved bits set
  ctl_wr(addr, 32'hFEFF_FF00);
  ctl_expect(addr, 32'h02FF_F100, '1, {name, " largest fields"});
  ctl_wr(addr, 32'h0004_0001);
  ctl_expect(addr, 32'h0004_0001, '1, {name, " smallest fields"});

  // A write of byte 1 loads the tracked lag
  ctl_wr(addr, 32'h0000_5000, CTL_OKAY, 4'b0010);
  ctl_expect(addr, 32'h0004_5001, '1, {name, " strobe 0010"});
  ctl_expect(addr + 16'h10, 32'd5, 32'hF, {name, " tracked lag"});
  ctl_wr(addr, CTL_TRAIN_CFG_RESET);
  ctl_expect(addr + 16'h10, 32'd0, 32'hF, {name, " tracked lag after the reset value"});
endtask

// Check the refusal of MAST_START beyond N_MAST and its copy to MAST_CUR by LOAD
task automatic ctl_check_nav_ctrl();
  if (N_MAST < 256) begin
    ctl_wr(CTL_REG_NAV_CTRL, 32'hFFFF_FFFF, CTL_SLVERR);
    ctl_wr(CTL_REG_NAV_CTRL, 32'(N_MAST), CTL_SLVERR);
    ctl_expect(CTL_REG_NAV_CTRL, 32'd0, '1, "NAV_CTRL after refused values");
  end
  ctl_wr(CTL_REG_NAV_CTRL, 32'hFFFF_FF00 | 32'(N_MAST - 1));
  ctl_expect(CTL_REG_NAV_CTRL, 32'(N_MAST - 1), '1, "NAV_CTRL with LOAD");
  ctl_expect(CTL_REG_NAV_STATUS, 32'(N_MAST - 1), '1, "MAST_CUR after LOAD");

  // Load MAST_START as it stands after WSTRB
  ctl_wr(CTL_REG_NAV_CTRL, 32'd2, CTL_OKAY, 4'b0010);
  ctl_wr(CTL_REG_NAV_CTRL, 32'd2, CTL_OKAY, 4'b0001);
  ctl_expect(CTL_REG_NAV_CTRL, 32'd2, '1, "NAV_CTRL strobe 0001");
  ctl_expect(CTL_REG_NAV_STATUS, 32'(N_MAST - 1), '1, "MAST_CUR without LOAD");
  ctl_wr(CTL_REG_NAV_CTRL, 32'h0000_01FF, CTL_OKAY, 4'b0010);
  ctl_expect(CTL_REG_NAV_STATUS, 32'd2, '1, "MAST_CUR after LOAD strobe 0010");
  ctl_wr(CTL_REG_NAV_CTRL, 32'h0000_0100);
  ctl_expect(CTL_REG_NAV_CTRL, 32'd0, '1, "NAV_CTRL zeros");
  ctl_expect(CTL_REG_NAV_STATUS, 32'd0, '1, "MAST_CUR after LOAD of 0");
endtask

function automatic logic [15:0] ctl_mast_reg(int entry, int word);
  return CTL_MAST_WINDOW + 16'(16 * entry + 4 * word);
endfunction

function automatic logic [15:0] ctl_hw_reg(logic [15:0] window, int beam, int elem, int part);
  return window + 16'(256 * beam + 8 * elem + 4 * part);
endfunction

function automatic logic [15:0] ctl_snap_reg(int beam, int row, int elem);
  return CTL_SNAP_WINDOW + 16'(8192 * beam + 128 * row + 4 * elem);
endfunction

// Training slots, mast table, channel vectors, weights and snapshots
task automatic ctl_check_windows();
  logic [31:0] mast_fields[4];
  logic [15:0] addr;
  int entries[2];

  // Write training slots with and without WSTRB
  addr = CTL_TRAIN_WINDOW + 16'(1024 * 3 + 4 * 255);
  ctl_wr(addr, 32'h1234_5678);
  ctl_wr(addr, 32'hAABB_CCDD, CTL_OKAY, 4'b0110);
  ctl_expect(addr, 32'h12BB_CC78, '1, "training slot 3 strobe 0110");
  ctl_wr(CTL_TRAIN_WINDOW, 32'h8000_7FFF);
  ctl_expect(CTL_TRAIN_WINDOW, 32'h8000_7FFF, '1, "training slot 0");

  // Check reserved bits and WSTRB of the mast table
  mast_fields = '{32'hFFFF_FFFF, 32'h00FF_FFFF, 32'h00FF_FFFF, 32'h8FF3_FFFF};
  entries = '{0, N_MAST - 1};
  foreach (entries[n]) begin
    for (int w = 0; w < 4; w++) begin
      ctl_wr(ctl_mast_reg(entries[n], w), 32'hFFFF_FFFF);
      ctl_expect(ctl_mast_reg(entries[n], w), mast_fields[w], '1,
                 $sformatf("mast entry %0d word %0d", entries[n], w));
    end
  end
  ctl_wr(ctl_mast_reg(N_MAST - 1, 3), 32'd0, CTL_OKAY, 4'b1001);
  ctl_expect(ctl_mast_reg(N_MAST - 1, 3), 32'h00F3_FF00, '1, "mast word 3 strobe 1001");
  for (int w = 0; w < 4; w++) ctl_wr(ctl_mast_reg(N_MAST - 1, w), 32'd0);

  // Read zero channel vectors and weights after rst_n, refuse writes
  addr = ctl_hw_reg(CTL_CHAN_WINDOW, N_BEAM - 1, N_ELEM - 1, 1);
  ctl_expect(addr, 32'd0, '1, "last channel vector word");
  ctl_wr(addr, 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_expect(addr, 32'd0, '1, "channel vector after a refused write");
  addr = ctl_hw_reg(CTL_WEIGHT_WINDOW, 0, 0, 0);
  ctl_expect(addr, 32'd0, '1, "first weight word");
  ctl_wr(addr, 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_expect(addr, 32'd0, '1, "weight after a refused write");

  // Refuse snapshot writes
  ctl_wr(ctl_snap_reg(N_BEAM - 1, 63, N_ELEM - 1), 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_wr(ctl_snap_reg(0, 0, 0), 32'd0, CTL_SLVERR);
endtask

// Each soft reset alone, with a write and a read of the new windows in the first cycle after it
task automatic ctl_check_reset_windows();
  logic [15:0] waddr[3];
  logic [31:0] wdata[3];
  logic [15:0] raddr[3];
  logic [31:0] rvalue[3];
  logic [31:0] data;
  logic [1:0] wresp;
  logic [1:0] rresp;
  longint unsigned start;

  // Expect MAST_CUR loaded from MAST_START by the control-plane reset
  waddr = '{CTL_REG_TRAIN_SPACING, ctl_beam_reg(N_BEAM - 1, CTL_BEAM_SHIFT1), CTL_REG_HO_MARGIN};
  wdata = '{32'd9000, 32'h0040_0605, 32'h0000_0C00};
  raddr = '{ctl_beam_reg(0, CTL_BEAM_SHIFT0), CTL_REG_TX_LEVEL, CTL_REG_NAV_STATUS};
  rvalue = '{CTL_SHIFT_RESET, 32'h4000, 32'd3};
  ctl_wr(CTL_REG_NAV_CTRL, 32'd3);
  ctl_expect(CTL_REG_NAV_STATUS, 32'd0, '1, "MAST_CUR before the control-plane reset");
  for (int r = 0; r < 3; r++) begin
    start = cyc_now() + 30;
    if (r == 1) ctl_tx_low = '{start, start + CTL_RST_LEN - 1};
    if (r == 2) begin
      ctl_nav_low  = '{start, start + CTL_RST_LEN - 1};
      ctl_nav_high = '{start + CTL_RST_LEN, start + CTL_RST_LEN + 20};
    end
    ctl_wr_at(CTL_REG_RESET, 32'd1 << r, start, "soft reset");
    ctl_wait_until(start + CTL_RST_LEN, "first cycle after the soft reset");
    axil_write_read_same_cycle(waddr[r], wdata[r], 4'hF, wresp, raddr[r], data, rresp);
    if (wresp !== CTL_OKAY || rresp !== CTL_OKAY || data !== rvalue[r])
      $error(
          "[%0d] ctl: after soft reset %0d: responses %0d %0d, read %04h = %08h, expected %08h",
          cyc_now(),
          r,
          wresp,
          rresp,
          raddr[r],
          data,
          rvalue[r]
      );
    ctl_expect(waddr[r], wdata[r], '1, $sformatf("write in the first cycle after soft reset %0d", r));
    ctl_expect(CTL_REG_RESET, 32'd0, '1, $sformatf("RESET after soft reset %0d", r));
  end
  $display("[%0d] ctl: new windows accessed in the first cycle after each soft reset", cyc_now());

  // Restore the reset values
  ctl_wr(CTL_REG_TRAIN_SPACING, 32'd8000);
  ctl_wr(ctl_beam_reg(N_BEAM - 1, CTL_BEAM_SHIFT1), CTL_SHIFT_RESET);
  ctl_wr(CTL_REG_HO_MARGIN, 32'h800);
  ctl_wr(CTL_REG_NAV_CTRL, 32'h100);
endtask

// Access types, reset values, strobes and reserved bits

task automatic ctl_test_regs();
  ctl_reg_t regs[$];
  logic [31:0] earlier;
  logic [31:0] pattern;
  logic [31:0] rdata;
  logic [1:0] wresp;
  logic [1:0] rresp;
  logic [63:0] now_before;
  logic [63:0] now_read;
  longint unsigned start;

  // RESET reads 3 right after rst_n, then 0
  ctl_expect_reset_bits(3'b011, 0, "receive and transmit resets after rst_n");
  ctl_expect_reset_values("reset values");
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET after the reset that follows rst_n");
  ctl_reg_table(regs);

  // Every register: write ones, zeros and a pattern
  foreach (regs[k]) begin
    pattern = $urandom;
    case (regs[k].access)
      CTL_RW: begin
        if (regs[k].addr >= CTL_ELEM_WINDOW && (regs[k].addr & 16'h3F) == CTL_ELEM_SKEW) begin
          ctl_wr(regs[k].addr, 32'hFFFF_FFF8);
          ctl_expect(regs[k].addr, 32'd8, '1, regs[k].name);
          ctl_wr(regs[k].addr, 32'd9, CTL_SLVERR);
          ctl_wr(regs[k].addr, 32'hFFFF_FFFF, CTL_SLVERR);
          ctl_expect(regs[k].addr, 32'd8, '1, {regs[k].name, " after a refused value"});
          ctl_wr(regs[k].addr, 32'd0);
        end else if (regs[k].addr >= CTL_BEAM_WINDOW && regs[k].addr < CTL_ELEM_WINDOW &&
                     (regs[k].addr & 16'h3F) == CTL_BEAM_TRAIN_CFG) begin
          ctl_check_train_cfg(regs[k].addr, regs[k].name);
        end else if (regs[k].addr == CTL_REG_NAV_CTRL) begin
          ctl_check_nav_ctrl();
        end else if (regs[k].addr == CTL_REG_CTRL) begin
          ctl_check_ctrl();
        end else begin
          ctl_wr(regs[k].addr, 32'hFFFF_FFFF);
          ctl_expect(regs[k].addr, regs[k].field, '1, {regs[k].name, " ones"});
          ctl_wr(regs[k].addr, 32'd0);
          ctl_expect(regs[k].addr, 32'd0, '1, {regs[k].name, " zeros"});
          ctl_wr(regs[k].addr, pattern);
          ctl_expect(regs[k].addr, pattern & regs[k].field, '1, {regs[k].name, " pattern"});
          ctl_wr(regs[k].addr, regs[k].reset);
        end
      end
      CTL_RO, CTL_HWINIT: begin
        if (regs[k].fixed == '1) begin
          ctl_rd(regs[k].addr, earlier);
          ctl_wr(regs[k].addr, ~earlier);
          ctl_expect(regs[k].addr, earlier, '1, {regs[k].name, " after a write"});
        end else begin
          now_before = ts_now_model();
          ctl_wr(regs[k].addr, 32'd0);
          ctl_rd64(CTL_REG_TS_NOW_LO, now_read);
          if (now_read < now_before || now_read > ts_now_model())
            $error(
                "[%0d] ctl: TS_NOW %0h outside %0h to %0h",
                cyc_now(),
                now_read,
                now_before,
                ts_now_model()
            );
        end
      end
      CTL_SHADOW_RW: begin
        // Bank 0 is active after reset, bank 1 is a free shadow
        if ((regs[k].addr & 16'h3F) == CTL_BEAM_SHIFT0) begin
          ctl_wr(regs[k].addr, 32'hFFFF_FFFF, CTL_SLVERR);
          ctl_expect(regs[k].addr, CTL_SHIFT_RESET, '1, {regs[k].name, " of the active bank"});
        end else begin
          ctl_wr(regs[k].addr, 32'hFFFF_FFFF);
          ctl_expect(regs[k].addr, CTL_SHIFT_FIELDS, '1, {regs[k].name, " of the shadow"});
          ctl_wr(regs[k].addr, pattern);
          ctl_expect(regs[k].addr, pattern & CTL_SHIFT_FIELDS, '1, {regs[k].name, " of the shadow"});
          ctl_wr(regs[k].addr, CTL_SHIFT_RESET);
        end
      end
      default: ;
    endcase
  end

  // Self-clearing bits read 0 once done; a zero write starts nothing
  ctl_wr(CTL_REG_RESET, 32'd0);
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET after a zero write");
  ctl_wr(CTL_REG_RESET, 32'hFFFF_FFF8);
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET after a write to reserved bits");
  ctl_wr(CTL_REG_CMD, 32'd2);
  ctl_expect(CTL_REG_CMD, 32'd0, '1, "CMD after CNT_CLR");
  ctl_wr(CTL_REG_CMD_PUSH, 32'd0);
  ctl_expect(CTL_REG_SEQ_STATUS, 32'd0, '1, "SEQ_STATUS after a zero push write");
  ctl_wr(CTL_REG_INT_FORCE, 32'd0);
  ctl_expect(CTL_REG_INT_STAT, 32'd0, '1, "INT_STAT after a zero force");
  ctl_wr(CTL_REG_SHADOW_CTRL, 32'd0);
  ctl_expect(CTL_REG_SHADOW_STATE, 32'd0, '1, "SHADOW_STATE after a zero SHADOW_CTRL");
  ctl_wr(CTL_REG_HO_CTRL, 32'd1, CTL_SLVERR);
  ctl_expect(CTL_REG_HO_CTRL, 32'd0, '1, "HO_CTRL after INIT with AUTO clear");
  ctl_expect(CTL_REG_HO_STATUS, 32'd0, '1, "HO_STATUS after a refused INIT");
  ctl_wr(CTL_REG_HO_CTRL, 32'hFFFF_FFFE);
  ctl_expect(CTL_REG_HO_CTRL, 32'd0, '1, "HO_CTRL after TRK_RESTART");
  for (int b = 0; b < N_BEAM; b++) begin
    ctl_wr(ctl_beam_reg(b, CTL_BEAM_TRAIN_CTRL), 32'hFFFF_FFFE);
    ctl_expect(ctl_beam_reg(b, CTL_BEAM_TRAIN_CTRL), 32'd0, '1, "TRAIN_CTRL reserved bits");
  end

  // Byte strobes
  ctl_wr(CTL_REG_CMD_ARG0, 32'h1122_3344);
  ctl_wr(CTL_REG_CMD_ARG0, 32'hAABB_CCDD, CTL_OKAY, 4'b0101);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h11BB_33DD, '1, "strobes 0101");
  ctl_wr(CTL_REG_CMD_ARG0, 32'h5566_7788, CTL_OKAY, 4'b1010);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h55BB_77DD, '1, "strobes 1010");
  ctl_wr(CTL_REG_CMD_ARG0, 32'h0000_0000, CTL_OKAY, 4'b0000);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h55BB_77DD, '1, "strobes 0000");
  ctl_wr(CTL_REG_CMD_ARG0, 32'h0000_00EE, CTL_OKAY, 4'b0001);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h55BB_77EE, '1, "strobes 0001");
  ctl_wr(CTL_REG_CMD_CTRL, 32'hFFFF_FFFF, CTL_OKAY, 4'b0010);
  ctl_expect(CTL_REG_CMD_CTRL, 32'h0000_0100, '1, "CMD_CTRL strobes 0010");
  ctl_wr(CTL_REG_CMD_CTRL, 32'd0);
  ctl_wr(ctl_elem_reg(0, CTL_ELEM_GAIN_I), 32'hFFFF_FFFF, CTL_OKAY, 4'b0100);
  ctl_expect(ctl_elem_reg(0, CTL_ELEM_GAIN_I), 32'h0003_0000, '1, "GAIN_I strobes 0100");
  ctl_wr(ctl_elem_reg(0, CTL_ELEM_GAIN_I), 32'h0001_0000);
  ctl_wr(CTL_REG_INT_SIG_EN, 32'hFFFF_FFFF, CTL_OKAY, 4'b1100);
  ctl_expect(CTL_REG_INT_SIG_EN, 32'h001F_0000, '1, "INT_SIG_EN strobes 1100");
  ctl_wr(CTL_REG_INT_SIG_EN, 32'd0);
  ctl_wr(CTL_REG_RESET, 32'd7, CTL_OKAY, 4'b1110);
  ctl_expect(CTL_REG_RESET, 32'd0, '1, "RESET with byte 0 not written");
  ctl_wr(CTL_REG_INT_FORCE, 32'h0000_0101, CTL_OKAY, 4'b0010);
  ctl_expect(CTL_REG_INT_STAT, 32'h0000_0100, '1, "INT_FORCE strobe 0010");
  ctl_wr(CTL_REG_INT_STAT, 32'h0000_0100, CTL_OKAY, 4'b0001);
  ctl_expect(CTL_REG_INT_STAT, 32'h0000_0100, '1, "W1C with the byte not written");
  ctl_wr(CTL_REG_INT_STAT, 32'h0000_0100, CTL_OKAY, 4'b0010);
  ctl_expect(CTL_REG_INT_STAT, 32'd0, '1, "W1C strobe 0010");
  ctl_wr(ctl_coef_reg(1, 0, 0, 0, 0), 32'h0002_1234);
  ctl_wr(ctl_coef_reg(1, 0, 0, 0, 0), 32'hFFFF_FF56, CTL_OKAY, 4'b0001);
  ctl_expect(ctl_coef_reg(1, 0, 0, 0, 0), 32'h0002_1256, '1, "coefficient strobe 0001");
  ctl_wr(ctl_beam_reg(0, CTL_BEAM_SHIFT1), 32'hFFAA_1B0C, CTL_OKAY, 4'b0100);
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_SHIFT1), 32'h00AA_0700, '1, "SHIFT1 TX_MANT alone");
  ctl_wr(ctl_beam_reg(0, CTL_BEAM_SHIFT1), 32'hFFAA_1B0C, CTL_OKAY, 4'b0011);
  ctl_expect(ctl_beam_reg(0, CTL_BEAM_SHIFT1), 32'h00AA_1B0C, '1, "SHIFT1 shifts alone");
  ctl_wr(ctl_beam_reg(0, CTL_BEAM_SHIFT1), CTL_SHIFT_RESET);
  ctl_wr(CTL_REG_HO_MARGIN, 32'hFFFF_FFFF, CTL_OKAY, 4'b0100);
  ctl_expect(CTL_REG_HO_MARGIN, 32'h000F_0800, '1, "HO_MARGIN strobe 0100");
  ctl_wr(CTL_REG_HO_MARGIN, 32'h800);
  ctl_wr(CTL_REG_FS_REF, 32'hFFFF_FFFF, CTL_OKAY, 4'b1000);
  ctl_expect(CTL_REG_FS_REF, 32'h03_A83B, '1, "FS_REF reserved byte alone");
  ctl_check_windows();

  // TS_LOAD_ARM: a zero write leaves it, the load clears it
  ctl_wr(CTL_REG_TS_LOAD_LO, 32'h0000_8000);
  ctl_wr(CTL_REG_TS_LOAD_HI, 32'd0);
  ctl_wr(CTL_REG_CMD, 32'd1);
  ctl_wr(CTL_REG_CMD, 32'd0);
  ctl_expect(CTL_REG_CMD, 32'd1, '1, "TS_LOAD_ARM after a zero write");
  start = cyc_now();
  pulse_frame_sync();
  ctl_wait_until(start + CTL_D_LOAD + 2, "load");
  ctl_expect(CTL_REG_CMD, 32'd0, '1, "TS_LOAD_ARM after the load");
  ctl_expect_status(32'd1 << CTL_IRQ_TS_LOADED, ~(32'd1 << CTL_IRQ_CANCEL), "after the load");
  ctl_clear_status();

  // Address bits 1:0 are ignored
  for (int low = 1; low < 4; low++) begin
    ctl_expect(CTL_REG_ID | 16'(low), CTL_ID_VALUE, '1, "ID at an unaligned address");
    ctl_expect_refused(16'h00B0 | 16'(low));
  end
  ctl_wr(CTL_REG_CMD_ARG1 | 16'd3, 32'h0000_5A5B);
  ctl_expect(CTL_REG_CMD_ARG1 | 16'd2, 32'h0000_5A5B, '1,
             "CMD_ARG1 written at an unaligned address");
  ctl_wr(CTL_REG_CMD_ARG1, 32'd0);

  // A read meeting a write to the same register returns the old value
  axil_order = 2;
  ctl_wr(CTL_REG_CMD_ARG1, 32'h0101_0101);
  axil_write_read_same_cycle(CTL_REG_CMD_ARG1, 32'h0202_0202, 4'hF, wresp, CTL_REG_CMD_ARG1, rdata,
                             rresp);
  if (rdata !== 32'h0101_0101 || wresp !== CTL_OKAY || rresp !== CTL_OKAY)
    $error(
        "[%0d] ctl: read meeting a write returned %08h (%0d %0d), expected the old value",
        cyc_now(),
        rdata,
        wresp,
        rresp
    );
  ctl_expect(CTL_REG_CMD_ARG1, 32'h0202_0202, '1, "after a write that met a read");
  axil_order = 0;

  ctl_check_reset_windows();
  wait_cycles(20);
endtask

// Refused addresses

task automatic ctl_expect_refused(input logic [15:0] addr);
  logic [31:0] data;
  ctl_rd(addr, data, CTL_SLVERR);
  ctl_wr(addr, 32'hFFFF_FFFF, CTL_SLVERR);
endtask

task automatic ctl_test_reg_errors();
  int count;
  bit named;
  ctl_reg_t regs[$];
  ctl_reg_table(regs);
  count = 0;

  // Global offsets without a register
  for (int a = 0; a < 256; a += 4) begin
    named = 0;
    foreach (regs[k]) if (regs[k].addr == 16'(a)) named = 1;
    if (!named) begin
      ctl_expect_refused(16'(a));
      count++;
    end
  end

  // Beams beyond the build
  for (int b = N_BEAM; b < 4; b++) begin
    for (int o = 0; o < 64; o += 4) begin
      ctl_expect_refused(CTL_BEAM_WINDOW + 16'(64 * b + o));
      count++;
    end
  end

  // Gap up to the element window
  for (int a = 16'h0200; a < 16'h0800; a += 16'h0040) begin
    ctl_expect_refused(16'(a + 4 * $urandom_range(0, 15)));
    count++;
  end

  // Element windows: spare offsets and elements beyond the build
  for (int e = 0; e < 32; e++) begin
    for (int o = 0; o < 64; o += 4) begin
      if ((e < N_ELEM && o > CTL_ELEM_LAST && (e == 0 || e == N_ELEM - 1 || o == 16'h28)) ||
          (e >= N_ELEM && (e == N_ELEM || o == 0 || o == CTL_ELEM_LAST))) begin
        ctl_expect_refused(ctl_elem_reg(e, 16'(o)));
        count++;
      end
    end
  end

  // Mast entries beyond the build
  for (int m = N_MAST; m < 256; m += (m == N_MAST) ? 1 : 37) begin
    ctl_expect_refused(ctl_mast_reg(m, $urandom_range(0, 3)));
    count++;
  end

  // Channel vectors and weights of beams and elements beyond the build, and the gap after them
  for (int b = N_BEAM; b < 4; b++) begin
    ctl_expect_refused(ctl_hw_reg(CTL_CHAN_WINDOW, b, 0, 0));
    ctl_expect_refused(ctl_hw_reg(CTL_WEIGHT_WINDOW, b, N_ELEM - 1, 1));
    count += 2;
  end
  for (int e = N_ELEM; e < 32; e += (e == N_ELEM) ? 1 : 5) begin
    ctl_expect_refused(ctl_hw_reg(CTL_CHAN_WINDOW, 0, e, 1));
    ctl_expect_refused(ctl_hw_reg(CTL_WEIGHT_WINDOW, N_BEAM - 1, e, 0));
    count += 2;
  end
  for (int n = 0; n < 8; n++) begin
    ctl_expect_refused(16'h3800 + 16'(4 * $urandom_range(0, 511)));
    count++;
  end

  // Snapshots of beams and elements beyond the build
  for (int b = N_BEAM; b < 4; b++) begin
    ctl_expect_refused(ctl_snap_reg(b, 0, 0));
    ctl_expect_refused(ctl_snap_reg(b, 63, N_ELEM - 1));
    count += 2;
  end
  for (int e = N_ELEM; e < 32; e += (e == N_ELEM) ? 1 : 5) begin
    ctl_expect_refused(ctl_snap_reg(N_BEAM - 1, $urandom_range(0, 63), e));
    count++;
  end
  if (N_BEAM < 4 || N_ELEM < 32) begin
    ctl_expect_refused(16'hFFFC);
    count++;
  end

  // Coefficients beyond the build, in both banks
  for (int bank = 0; bank < 2; bank++) begin
    for (int b = N_BEAM; b < 4; b++) begin
      ctl_expect_refused(ctl_coef_reg(bank, b, 0, 0, 0));
      ctl_expect_refused(ctl_coef_reg(bank, b, N_ELEM - 1, N_TAP - 1, 1));
      count += 2;
    end
    for (int e = N_ELEM; e < 32; e += (e == N_ELEM) ? 1 : 5) begin
      ctl_expect_refused(ctl_coef_reg(bank, 0, e, 0, 0));
      count++;
    end
    for (int o = 8 * N_TAP; o < 64; o += 4) begin
      ctl_expect_refused(ctl_coef_reg(bank, N_BEAM - 1, N_ELEM - 1, 0, 0) + 16'(o));
      count++;
    end
  end
  $display("[%0d] ctl: %0d refused addresses read and written", cyc_now(), count);

  // Reads of built coefficients in both banks and of the last channel vector word succeed
  for (int bank = 0; bank < 2; bank++) begin
    logic [31:0] data;
    ctl_rd(ctl_coef_reg(bank, N_BEAM - 1, N_ELEM - 1, N_TAP - 1, 1), data);
  end
  ctl_expect(ctl_hw_reg(CTL_CHAN_WINDOW, N_BEAM - 1, N_ELEM - 1, 1), 32'd0, '1,
             "last channel vector word of the build");
endtask

// AXI orders and random ready delays

// An address that every build refuses
function automatic logic [15:0] ctl_spare_addr();
  case ($urandom_range(0, 3))
    0: return 16'h001C;
    1: return 16'h00B0 + 16'(4 * $urandom_range(0, 3));
    2: return 16'h0200 + 16'(4 * $urandom_range(0, 383));
    default: return 16'h3800 + 16'(4 * $urandom_range(0, 511));
  endcase
endfunction

task automatic ctl_test_axi_order();
  logic [31:0] value;
  logic [31:0] data;
  logic [15:0] addr;
  logic [15:0] targets[4];
  int count;

  targets[0] = CTL_REG_CMD_ARG0;
  targets[1] = CTL_REG_TS_LOAD_LO;
  targets[2] = ctl_beam_reg(N_BEAM - 1, CTL_BEAM_CFG);
  targets[3] = ctl_elem_reg(N_ELEM - 1, CTL_ELEM_DC);
  count = 0;
  for (int order = 0; order < 4; order++) begin
    for (int ready = 0; ready < 2; ready++) begin
      axil_order = order;
      axil_ready_random = ready[0];
      for (int n = 0; n < 12; n++) begin
        addr  = targets[$urandom_range(0, 3)];
        value = $urandom;
        ctl_wr(addr, value);
        ctl_rd(addr, data);
        if (addr == targets[2]) value &= 32'hFF33;
        if (data !== value)
          $error(
              "[%0d] ctl: order %0d ready %0d: %04h read %08h, wrote %08h",
              cyc_now(),
              order,
              ready,
              addr,
              data,
              value
          );
        ctl_expect_refused(ctl_spare_addr());
        count++;
      end

      // A read and a write of different registers at once
      for (int n = 0; n < 4; n++) begin
        logic [1:0] wresp;
        logic [1:0] rresp;
        axil_write_read_same_cycle(CTL_REG_CMD_ARG1, 32'(n), 4'hF, wresp, CTL_REG_ID, data, rresp);
        if (wresp !== CTL_OKAY || rresp !== CTL_OKAY || data !== CTL_ID_VALUE)
          $error("[%0d] ctl: write and read together: %0d %0d %08h", cyc_now(), wresp, rresp, data);
      end
      $display("[%0d] ctl: order %0d, random ready %0d done", cyc_now(), order, ready);
    end
  end
  axil_order = 0;
  axil_ready_random = 1'b0;
  $display("[%0d] ctl: %0d write and read pairs", cyc_now(), count);
endtask

// A W1C clear in the cycle of a hardware set

// Start an event in a known cycle: 0 a swap (SWAP_DONE), 1 a timestamp load (TS_LOADED, CANCEL)
logic [63:0] ctl_guard_end = '0;

task automatic ctl_trigger_event(input int kind, output longint unsigned event_cyc);
  logic [63:0] t;
  longint unsigned frame_cyc;
  if (kind == 0) begin
    ctl_wait_now(ctl_guard_end);
    ctl_write_shadow(0, 2, '0, 0);
    ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
    t = ts_now_model() + 300;
    ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0);
    event_cyc = ctl_cyc_of(t - CTL_A);
    ctl_master[0] = 1 - ctl_master[0];
    ctl_guard_end = t - CTL_A + CTL_GUARD_LEN + 4;
  end else begin
    ctl_command(CTL_KIND_NCO, 0, 0, ts_now_model() + 3000, 32'd7, 32'd0);
    ctl_wr(CTL_REG_TS_LOAD_LO, 32'($urandom_range(32'h0010_0000, 32'h7FFF_FFFF)));
    ctl_wr(CTL_REG_TS_LOAD_HI, 32'd0);
    ctl_wr(CTL_REG_CMD, 32'd1);
    wait_cycles(2);
    frame_cyc = cyc_now();
    pulse_frame_sync();
    event_cyc = frame_cyc + CTL_D_LOAD;
  end
endtask

// The status may read 1 up to two cycles after its event, so the cycle in which the bit first
// reads 1 is taken from irq, which follows one cycle later. A W1C whose BVALID rises in that
// cycle meets the set on the same clock edge and must leave the bit set; one cycle later it
// must clear it.
task automatic ctl_collide(input int kind, input int bit_index);
  logic [31:0] one;
  longint unsigned event_cyc;
  int lag;

  one = 32'd1 << bit_index;
  ctl_wr(CTL_REG_INT_SIG_EN, one);
  ctl_clear_status();
  ctl_trigger_event(kind, event_cyc);
  ctl_wait_until(event_cyc + 8, "irq after the event");
  lag = -1;
  for (int d = 0; d < 6; d++) begin
    if (ctl_irq_at(event_cyc + d)) begin
      lag = d - 1;
      break;
    end
  end
  $display("[%0d] ctl: status bit %0d reads 1 from %0d cycles after its event", cyc_now(),
           bit_index, lag);
  if (lag < 0 || lag > 2) begin
    $error("[%0d] ctl: status bit %0d reads 1 %0d cycles after its event, at most 2 allowed",
           cyc_now(), bit_index, lag);
    lag = 1;
  end

  // W1C one cycle before, on and one cycle after the edge of the set
  for (int offset = -1; offset <= 1; offset++) begin
    ctl_clear_status();
    ctl_trigger_event(kind, event_cyc);
    ctl_wr_at(CTL_REG_INT_STAT, one, longint'(event_cyc) + lag + offset, "W1C near the event");
    ctl_wait_until(event_cyc + 8, "status after the event");
    ctl_expect_status(offset <= 0 ? one : 32'd0, one, $sformatf(
                      "W1C %0d cycles from the set of bit %0d", offset, bit_index));
  end
  ctl_clear_status();
  ctl_wr(CTL_REG_INT_SIG_EN, 32'd0);
endtask

task automatic ctl_test_w1c_collide();
  elem_idle();
  ctl_learn_write_lat();
  ctl_collide(0, CTL_IRQ_SWAP_DONE);
  ctl_collide(1, CTL_IRQ_TS_LOADED);
  ctl_collide(1, CTL_IRQ_CANCEL);
  wait_cycles(20);
endtask

// INT_FORCE of every bit, status enables

task automatic ctl_test_int_force();
  logic [31:0] one;
  elem_idle();
  ctl_expect_status(32'd0, '1, "at start");
  for (int b = 0; b < CTL_IRQ_BITS; b++) begin
    one = 32'd1 << b;

    // Enabled: the force sets exactly that bit, W1C clears it
    ctl_wr(CTL_REG_INT_FORCE, one);
    ctl_expect_status(one, '1, $sformatf("force of bit %0d", b));
    ctl_expect(CTL_REG_INT_FORCE, 32'd0, '1, "INT_FORCE reads 0");
    ctl_wr(CTL_REG_INT_STAT, ~one);
    ctl_expect_status(one, '1, $sformatf("W1C of the other bits, bit %0d", b));
    ctl_wr(CTL_REG_INT_STAT, one);
    ctl_expect_status(32'd0, '1, $sformatf("W1C of bit %0d", b));

    // Disabled: the force does nothing, a set bit stays when its enable drops
    ctl_wr(CTL_REG_INT_STAT_EN, CTL_IRQ_ALL & ~one);
    ctl_wr(CTL_REG_INT_FORCE, CTL_IRQ_ALL);
    ctl_expect_status(CTL_IRQ_ALL & ~one, '1, $sformatf("force with bit %0d disabled", b));
    ctl_clear_status();
    ctl_wr(CTL_REG_INT_STAT_EN, CTL_IRQ_ALL);
    ctl_wr(CTL_REG_INT_FORCE, one);
    ctl_wr(CTL_REG_INT_STAT_EN, 32'd0);
    ctl_expect_status(one, '1, $sformatf("bit %0d after its enable dropped", b));
    ctl_wr(CTL_REG_INT_STAT_EN, CTL_IRQ_ALL);
    ctl_clear_status();
  end

  // A hardware event with its enable off leaves the bit clear
  ctl_wr(CTL_REG_INT_STAT_EN, CTL_IRQ_ALL & ~(32'd1 << CTL_IRQ_LATE));
  ctl_command(CTL_KIND_NCO, 0, 0, 64'd1, 32'd1, 32'd0, CTL_REASON_LATE, 0);
  ctl_expect_status(32'd0, '1, "late push with LATE disabled");
  ctl_wr(CTL_REG_INT_STAT_EN, CTL_IRQ_ALL);
  ctl_command(CTL_KIND_NCO, 0, 0, 64'd1, 32'd1, 32'd0, CTL_REASON_LATE, 0);
  ctl_expect_status(32'd1 << CTL_IRQ_LATE, '1, "late push with LATE enabled");
  ctl_wr(CTL_REG_INT_FORCE, CTL_IRQ_ALL);
  ctl_expect_status(CTL_IRQ_ALL, '1, "force of every bit");
  ctl_wr(CTL_REG_INT_STAT, 32'd0);
  ctl_expect_status(CTL_IRQ_ALL, '1, "W1C of zero");
  ctl_clear_status();
  ctl_expect_status(32'd0, '1, "W1C of every bit");
endtask

// irq follows status and signal enables one cycle later

// A write holds its new value from the BVALID cycle, so irq changes in the next cycle
task automatic ctl_check_irq_edge(input longint unsigned b_cycle, input bit level,
                                  input string what);
  bit level_before;
  bit level_on;
  bit level_after;
  ctl_wait_until(b_cycle + 5, "irq check");
  level_before = ctl_irq_at(b_cycle);
  level_on = ctl_irq_at(b_cycle + 1);
  level_after = ctl_irq_at(b_cycle + 2);
  if (level_before !== !level || level_on !== level || level_after !== level)
    $error(
        "[%0d] ctl: %s: irq %b %b %b in cycles %0d to %0d, expected the change to %b in %0d",
        cyc_now(),
        what,
        level_before,
        level_on,
        level_after,
        b_cycle,
        b_cycle + 2,
        level,
        b_cycle + 1
    );
endtask

task automatic ctl_check_irq_level(input longint unsigned from, input bit level, input string what);
  for (longint unsigned c = from; c + 1 < cyc_now(); c++)
    if (ctl_irq_at(c) !== level) begin
      $error("[%0d] ctl: %s: irq %b in cycle %0d, expected %b", cyc_now(), what, ctl_irq_at(c), c,
             level);
      break;
    end
endtask

task automatic ctl_test_irq();
  logic [31:0] one;
  longint unsigned from;
  elem_idle();
  wait_cycles(4);
  ctl_check_irq_level(1, 0, "after reset");
  for (int b = 0; b < CTL_IRQ_BITS; b++) begin
    one = 32'd1 << b;

    // Signal enabled: irq rises one cycle after the status
    ctl_wr(CTL_REG_INT_SIG_EN, one);
    ctl_wr(CTL_REG_INT_FORCE, one);
    ctl_check_irq_edge(b_last_cyc, 1, $sformatf("force of bit %0d", b));
    from = cyc_now();
    ctl_wr(CTL_REG_INT_STAT, ~one);
    ctl_check_irq_level(from, 1, $sformatf("W1C of other bits, bit %0d", b));
    ctl_wr(CTL_REG_INT_STAT, one);
    ctl_check_irq_edge(b_last_cyc, 0, $sformatf("W1C of bit %0d", b));

    // Masked: status set, irq low until the signal enable comes
    ctl_wr(CTL_REG_INT_SIG_EN, CTL_IRQ_ALL & ~one);
    from = cyc_now();
    ctl_wr(CTL_REG_INT_FORCE, one);
    wait_cycles(6);
    ctl_check_irq_level(from, 0, $sformatf("bit %0d masked", b));
    ctl_wr(CTL_REG_INT_SIG_EN, one);
    ctl_check_irq_edge(b_last_cyc, 1, $sformatf("signal enable of bit %0d", b));
    ctl_wr(CTL_REG_INT_SIG_EN, 32'd0);
    ctl_check_irq_edge(b_last_cyc, 0, $sformatf("signal enable of bit %0d off", b));
    ctl_clear_status();
  end

  // A hardware event with its signal enabled
  ctl_wr(CTL_REG_INT_SIG_EN, 32'd1 << CTL_IRQ_CMD_INVALID);
  ctl_command(CTL_KIND_RESERVED, 0, 0, 64'd1, 32'd1, 32'd0, CTL_REASON_INVALID, 0);
  wait_cycles(3);
  if (ctl_irq_at(cyc_now() - 2) !== 1'b1)
    $error("[%0d] ctl: irq low after an invalid push with its signal enabled", cyc_now());
  ctl_clear_status();
  wait_cycles(4);
  if (ctl_irq_at(cyc_now() - 2) !== 1'b0)
    $error("[%0d] ctl: irq high after the status was cleared", cyc_now());
  ctl_wr(CTL_REG_INT_SIG_EN, 32'd0);
endtask

// Run a test by name

// Generator runs meeting software's ready mark

localparam int CTL_GEN_PACE = 0;
localparam int CTL_GEN_BEAM = 1;
localparam int CTL_GEN_RUN = 2 * N_ELEM * N_TAP + N_ELEM + 110;

// Generator activity of each beam, seen through the design's own signals
bit ctl_gen_watch = 0;
longint ctl_gen_rise[4];
longint ctl_gen_ready[4];
longint ctl_gen_shift[4];
longint ctl_gen_first_write[4];
longint ctl_gen_last_write[4];
int ctl_gen_writes[4];
logic [3:0] ctl_gen_busy_last = '0;

`ifndef LSBF_NETLIST
always @(posedge clk) begin
  longint c;
  logic [3:0] busy;
  if (ctl_gen_watch && rst_n && u_log.cyc > 0) begin
    c = longint'(u_log.cyc) - 1;
    busy = 4'(u_dut.gen_busy);
    for (int b = 0; b < N_BEAM; b++) begin
      if (busy[b] && !ctl_gen_busy_last[b]) ctl_gen_rise[b] = c;
      if (u_dut.gen_ready[b]) ctl_gen_ready[b] = c;
      if (u_dut.gen_wr_en && u_dut.gen_wr_field == `LSBF_FIELD_COEF &&
          int'(u_dut.gen_wr_beam) == b) begin
        if (ctl_gen_writes[b] == 0) ctl_gen_first_write[b] = c;
        ctl_gen_last_write[b] = c;
        ctl_gen_writes[b]++;
      end
      if (u_dut.gen_wr_en && u_dut.gen_wr_field == `LSBF_FIELD_TXG && int'(u_dut.gen_wr_beam) == b)
        ctl_gen_shift[b] = c;
    end
    ctl_gen_busy_last = busy;
  end
end
`else
// Stop a test that needs the generator's signals, which a netlist does not keep
always @(posedge clk) begin
  if (ctl_gen_watch) $fatal(1, "the generator watch reads signals inside the design and cannot run on a netlist");
end
`endif

function automatic void ctl_gen_clear();
  for (int b = 0; b < 4; b++) begin
    ctl_gen_rise[b] = -1;
    ctl_gen_ready[b] = -1;
    ctl_gen_shift[b] = -1;
    ctl_gen_first_write[b] = -1;
    ctl_gen_last_write[b] = -1;
    ctl_gen_writes[b] = 0;
  end
endfunction

// Check a beam's run against the start and ready-marking cycles of the specification
function automatic void ctl_gen_expect_run(int beam, longint start, longint ready, string what);
  if (ctl_gen_rise[beam] != start + 1 || ctl_gen_ready[beam] != ready ||
      ctl_gen_shift[beam] != ready - 1 || ctl_gen_writes[beam] != N_ELEM * N_TAP ||
      ctl_gen_first_write[beam] <= start || ctl_gen_last_write[beam] >= ready - 1)
    $error(
        "[%0d] ctl: %s run of beam %0d: busy from %0d, %0d writes %0d to %0d, shift %0d, ready %0d; expected busy from %0d, shift %0d, ready %0d",
        cyc_now(), what, beam, ctl_gen_rise[beam], ctl_gen_writes[beam],
        ctl_gen_first_write[beam], ctl_gen_last_write[beam], ctl_gen_shift[beam],
        ctl_gen_ready[beam], start + 1, ready - 1, ready);
endfunction

// Write so that the judgement falls in a given cycle, and check the response
task automatic ctl_gen_wr_judged(input logic [15:0] addr, input logic [31:0] data,
                                 input longint unsigned judge_cycle,
                                 input logic [1:0] expect_resp, input string what);
  logic [1:0] resp;
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  ctl_wait_until(judge_cycle + 1 - ctl_write_lat, what);
  axil_write(addr, data, 4'hF, resp);
  if (longint'(b_last_cyc) != judge_cycle + 1)
    $error("[%0d] ctl: %s meant to be judged in cycle %0d, BVALID rose in %0d", cyc_now(), what,
           judge_cycle, b_last_cyc);
  if (resp !== expect_resp)
    $error("[%0d] ctl: %s response %0d, expected %0d", b_last_cyc, what, resp, expect_resp);
endtask

// Random coefficients and shifts in a beam's free shadow, which a whole run replaces
task automatic ctl_gen_fill_own(input int beam);
  int bank;
  bank = 1 - ctl_master[beam];
  for (int e = 0; e < N_ELEM; e++)
    for (int k = 0; k < N_TAP; k++)
      for (int part = 0; part < 2; part++)
        ctl_wr(ctl_coef_reg(bank, beam, e, k, part), 32'(18'($urandom)));
  ctl_wr(ctl_beam_reg(beam, bank ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), {
         8'd0, 8'($urandom_range(64, 255)), 3'd0, 5'd24, 3'd0, 5'd17});
endtask

// Read a beam's shadow back, so the checker learns what the generator left there
task automatic ctl_gen_read_shadow(input int beam);
  int bank;
  logic [31:0] data;
  bank = 1 - ctl_master[beam];
  for (int e = 0; e < N_ELEM; e++)
    for (int k = 0; k < N_TAP; k++)
      for (int part = 0; part < 2; part++) ctl_rd(ctl_coef_reg(bank, beam, e, k, part), data);
  ctl_rd(ctl_beam_reg(beam, bank ? CTL_BEAM_SHIFT1 : CTL_BEAM_SHIFT0), data);
endtask

// A re-steer of the pacing beam, then one of the beam under test that waits for it, and a
// READY write of that beam judged at an offset from its run: 0 the cycle before the run's
// start, 1 the start, 2 mid-run before the writes, 3 the run's last write, 4 the ready mark,
// 5 the cycle after, 6 between the coefficient writes, placed from the pacing run's writes
task automatic ctl_gen_case(input int where);
  string names[7] = '{"before the start", "at the start", "mid-run", "at the last write",
                      "at the ready mark", "after the ready mark", "between the writes"};
  logic [31:0] state;
  longint pace_request, pace_start, pace_ready;
  longint beam_request, beam_start, beam_ready;
  longint judge;
  bit applies;
  int expect_state[4];

  // Both shadows free, the tested one with coefficients of its own
  ctl_gen_fill_own(CTL_GEN_BEAM);
  for (int b = 0; b < 2; b++)
    ctl_wr(ctl_beam_reg(b, CTL_BEAM_DIR), {16'd0, 16'($urandom_range(0, 26000) - 13000)});
  ctl_gen_clear();

  // Two re-steers, the second one waiting for the generator
  ctl_wr(ctl_beam_reg(CTL_GEN_PACE, CTL_BEAM_TRAIN_CTRL), 32'd1);
  pace_request = longint'(b_last_cyc);
  measure($sformatf("ADAPT_RESTEER %0d %0d", CTL_GEN_PACE, pace_request));
  ctl_wr(ctl_beam_reg(CTL_GEN_BEAM, CTL_BEAM_TRAIN_CTRL), 32'd1);
  beam_request = longint'(b_last_cyc);
  pace_start = pace_request + 1;
  pace_ready = pace_start + 1 + CTL_GEN_RUN;
  beam_start = pace_ready + 1;
  beam_ready = beam_start + 1 + CTL_GEN_RUN;
  case (where)
    0: judge = beam_start - 1;
    1: judge = beam_start;
    2: judge = beam_start + 1 + CTL_GEN_RUN / 2;
    3: judge = beam_ready - 1;
    4: judge = beam_ready;
    5: judge = beam_ready + 1;
    default: begin
      ctl_wait_until(longint'(pace_ready) - 8, "the pacing run's writes");
      if (ctl_gen_writes[CTL_GEN_PACE] != N_ELEM * N_TAP)
        $error("[%0d] ctl: pacing run wrote %0d coefficients", cyc_now(),
               ctl_gen_writes[CTL_GEN_PACE]);
      judge = beam_start + (ctl_gen_first_write[CTL_GEN_PACE] - pace_start) + N_ELEM * N_TAP / 2;
    end
  endcase
  applies = (where == 0);
  $display("[%0d] ctl: READY of beam %0d %s, judged in %0d (run %0d to %0d)", cyc_now(),
           CTL_GEN_BEAM, names[where], judge, beam_start, beam_ready);
  ctl_gen_wr_judged(CTL_REG_SHADOW_CTRL, 32'd1 << CTL_GEN_BEAM, longint'(judge),
                    applies ? CTL_OKAY : CTL_SLVERR, names[where]);

  // The shadow stays free to the ready mark unless the write applied
  if (!applies && judge + 1 < beam_ready - 8) begin
    ctl_rd(CTL_REG_SHADOW_STATE, state);
    if (state[2*CTL_GEN_BEAM+:2] !== 2'(CTL_FREE))
      $error("[%0d] ctl: beam %0d shadow %0d during its run, expected free", r_last_cyc,
             CTL_GEN_BEAM, state[2*CTL_GEN_BEAM+:2]);
  end
  ctl_wait_until(longint'(beam_ready) + 8, "end of the runs");
  ctl_gen_expect_run(CTL_GEN_PACE, pace_start, pace_ready, "pacing");
  if (applies) begin
    if (ctl_gen_rise[CTL_GEN_BEAM] >= 0 || ctl_gen_writes[CTL_GEN_BEAM] != 0)
      $error("[%0d] ctl: beam %0d ran after its shadow was marked ready", cyc_now(), CTL_GEN_BEAM);
  end else begin
    ctl_gen_expect_run(CTL_GEN_BEAM, beam_start, beam_ready, names[where]);
    measure($sformatf("ADAPT_RESTEER %0d %0d", CTL_GEN_BEAM, beam_request));
  end

  // Both shadows ready, read back, then swapped in
  for (int b = 0; b < 4; b++) expect_state[b] = -1;
  expect_state[CTL_GEN_PACE] = CTL_READY;
  expect_state[CTL_GEN_BEAM] = CTL_READY;
  ctl_expect_shadows(expect_state, "after the runs");
  ctl_gen_read_shadow(CTL_GEN_PACE);
  ctl_gen_read_shadow(CTL_GEN_BEAM);
  ctl_command(CTL_KIND_SWAP, 0, 1, '0, 32'd3, 32'd0);
  ctl_wait_now(ctl_ins_t - CTL_A + 2);
  ctl_master[CTL_GEN_PACE] ^= 1;
  ctl_master[CTL_GEN_BEAM] ^= 1;
  ctl_wait_now(ctl_ins_t - CTL_A + CTL_GUARD_LEN + 4);
  expect_state[CTL_GEN_PACE] = CTL_FREE;
  expect_state[CTL_GEN_BEAM] = CTL_FREE;
  ctl_expect_shadows(expect_state, "after the swap");
  wait_cycles(300);
endtask

task automatic ctl_test_shadow_gen();
  int order[7] = '{0, 1, 2, 3, 4, 5, 6};
  if (N_BEAM < 2) begin
    $error("[%0d] ctl: ctl_shadow_gen needs two beams", cyc_now());
    return;
  end
  ctl_gen_watch = 1;
  elem_random(80);
  order.shuffle();
  foreach (order[i]) ctl_gen_case(order[i]);
endtask

// Address bits 1:0 on every register and window

// Read a word at its aligned address and at the three offsets, and compare
task automatic ctl_low_read(input logic [15:0] addr, input logic [31:0] mask, input string name,
                            inout int count);
  logic [31:0] aligned;
  logic [31:0] data;
  logic [1:0] aligned_resp;
  logic [1:0] resp;
  axil_read(addr, aligned, aligned_resp);
  for (int low = 1; low < 4; low++) begin
    axil_read(addr | 16'(low), data, resp);
    count++;
    if (resp !== aligned_resp || (data & mask) !== (aligned & mask))
      $error(
          "[%0d] ctl: %s read %04h = %08h response %0d, at %04h %08h response %0d (mask %08h)",
          r_last_cyc,
          name,
          addr | 16'(low),
          data,
          resp,
          addr,
          aligned,
          aligned_resp,
          mask
      );
  end
endtask

// Write at an offset, read back at the aligned address
task automatic ctl_low_write(input logic [15:0] addr, input int low, input logic [31:0] data,
                             input logic [31:0] expect_value, input string name);
  ctl_wr(addr | 16'(low), data);
  ctl_expect(addr, expect_value, '1, $sformatf("%s written at %04h", name, addr | 16'(low)));
endtask

task automatic ctl_test_addr_low_bits();
  ctl_reg_t regs[$];
  logic [15:0] addr;
  logic [31:0] mask;
  logic [31:0] value;
  logic [31:0] earlier;
  logic [15:0] last_words[$];
  string name;
  int count;
  int low;

  ctl_reg_table(regs);
  count = 0;

  // Every global offset, mapped or not
  for (int a = 0; a < 256; a += 4) begin
    mask = '1;
    name = "global hole";
    foreach (regs[k]) begin
      if (regs[k].addr == 16'(a)) begin
        mask = regs[k].fixed;
        name = regs[k].name;
      end
    end
    ctl_low_read(16'(a), mask, name, count);
  end
  $display("[%0d] ctl: global window read at every offset", cyc_now());

  // Every per-beam offset, built beams or not
  for (int a = 16'h0100; a < 16'h0200; a += 4) begin
    mask = '1;
    name = "per-beam word";
    foreach (regs[k]) begin
      if (regs[k].addr == 16'(a)) begin
        mask = regs[k].fixed;
        name = regs[k].name;
      end
    end
    ctl_low_read(16'(a), mask, name, count);
  end
  $display("[%0d] ctl: per-beam window read at every offset", cyc_now());

  // Per-element registers of the built elements and the first word past them
  foreach (regs[k])
    if (regs[k].addr >= CTL_ELEM_WINDOW) ctl_low_read(regs[k].addr, regs[k].fixed, regs[k].name, count);
  ctl_low_read(ctl_elem_reg(0, CTL_ELEM_LAST + 16'd4), '1, "per-element spare word", count);
  ctl_low_read(ctl_elem_reg(N_ELEM - 1, 16'h3C), '1, "per-element spare word", count);
  $display("[%0d] ctl: per-element registers read at every offset", cyc_now());

  // Adaptive loop and navigation windows, first and last words
  for (int w = 0; w < 4; w++) begin
    ctl_low_read(ctl_mast_reg(0, w), '1, "mast entry 0", count);
    ctl_low_read(ctl_mast_reg(N_MAST - 1, w), '1, "last mast entry", count);
  end
  for (int s = 0; s < 4; s++) begin
    ctl_low_read(CTL_TRAIN_WINDOW + 16'(1024 * s), '1, "training slot word 0", count);
    ctl_low_read(CTL_TRAIN_WINDOW + 16'(1024 * s + 4 * 255), '1, "training slot word 255", count);
  end
  for (int b = 0; b < N_BEAM; b++) begin
    ctl_low_read(ctl_hw_reg(CTL_CHAN_WINDOW, b, 0, 0), '1, "channel vector", count);
    ctl_low_read(ctl_hw_reg(CTL_CHAN_WINDOW, b, N_ELEM - 1, 1), '1, "channel vector", count);
    ctl_low_read(ctl_hw_reg(CTL_WEIGHT_WINDOW, b, 0, 0), '1, "weight", count);
    ctl_low_read(ctl_hw_reg(CTL_WEIGHT_WINDOW, b, N_ELEM - 1, 1), '1, "weight", count);
  end
  for (int bank = 0; bank < 2; bank++) begin
    ctl_low_read(ctl_coef_reg(bank, 0, 0, 0, 0), '1, "coefficient", count);
    ctl_low_read(ctl_coef_reg(bank, N_BEAM - 1, N_ELEM - 1, N_TAP - 1, 1), '1, "coefficient", count);
  end

  // Read the last word of every window. Snapshot RAMs have no reset value, so the snapshot
  // window is read only where the build refuses it.
  last_words = '{16'h00FC, 16'h01FC, 16'h07FC, 16'h0FFC, 16'h1FFC, 16'h2FFC, 16'h37FC, 16'h3FFC,
                 16'h5FFC, 16'h7FFC};
  if (N_BEAM < 4 || N_ELEM < 32) last_words.push_back(16'hFFFC);
  foreach (last_words[n]) ctl_low_read(last_words[n], '1, "last word of a window", count);
  $display("[%0d] ctl: %0d reads at offsets 1 to 3 done", cyc_now(), count);

  // Writes at an offset act on the aligned register
  foreach (regs[k]) begin
    low = 1 + k % 3;
    addr = regs[k].addr;
    case (regs[k].access)
      CTL_RW: begin
        if (addr == CTL_REG_CTRL) begin
          ctl_low_write(addr, low, 32'd0, 32'd0, regs[k].name);
          continue;
        end else if (addr == CTL_REG_NAV_CTRL) begin
          value = 32'd3;
        end else if (addr >= CTL_ELEM_WINDOW && (addr & 16'h3F) == CTL_ELEM_SKEW) begin
          value = 32'd5;
        end else if (addr >= CTL_BEAM_WINDOW && addr < CTL_ELEM_WINDOW &&
                     (addr & 16'h3F) == CTL_BEAM_TRAIN_CFG) begin
          value = 32'h0006_0080;
        end else begin
          value = $urandom;
        end
        ctl_low_write(addr, low, value, value & regs[k].field, regs[k].name);
        ctl_wr(addr, regs[k].reset);
      end
      CTL_RO, CTL_HWINIT: begin
        if (regs[k].fixed == '1) begin
          ctl_rd(addr, earlier);
          ctl_low_write(addr, low, ~earlier, earlier, regs[k].name);
        end
      end
      CTL_SHADOW_RW: begin
        if ((addr & 16'h3F) == CTL_BEAM_SHIFT0) begin
          ctl_wr(addr | 16'(low), 32'hFFFF_FFFF, CTL_SLVERR);
          ctl_expect(addr, CTL_SHIFT_RESET, '1, {regs[k].name, " of the active bank"});
        end else begin
          value = $urandom;
          ctl_low_write(addr, low, value, value & CTL_SHIFT_FIELDS, regs[k].name);
          ctl_wr(addr, CTL_SHIFT_RESET);
        end
      end
      default: ;
    endcase
  end
  $display("[%0d] ctl: registers written at offsets 1 to 3", cyc_now());

  // Refused writes at an offset
  ctl_wr(16'h00B1, 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_wr(16'h00BF, 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_wr(ctl_hw_reg(CTL_CHAN_WINDOW, 0, 0, 0) | 16'd1, 32'hFFFF_FFFF, CTL_SLVERR);
  ctl_wr(ctl_hw_reg(CTL_WEIGHT_WINDOW, N_BEAM - 1, N_ELEM - 1, 1) | 16'd3, 32'd1, CTL_SLVERR);
  ctl_expect(ctl_hw_reg(CTL_CHAN_WINDOW, 0, 0, 0), 32'd0, '1, "channel vector after a refused write");

  // Byte strobes keep their lanes at an offset
  ctl_wr(CTL_REG_CMD_ARG0, 32'h1122_3344);
  ctl_wr(CTL_REG_CMD_ARG0 | 16'd2, 32'hAABB_CCDD, CTL_OKAY, 4'b0011);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h1122_CCDD, '1, "CMD_ARG0 strobe 0011 at offset 2");
  ctl_wr(CTL_REG_CMD_ARG0 | 16'd1, 32'h5566_7788, CTL_OKAY, 4'b1000);
  ctl_expect(CTL_REG_CMD_ARG0, 32'h5522_CCDD, '1, "CMD_ARG0 strobe 1000 at offset 1");
  ctl_wr(CTL_REG_CMD_ARG0, 32'd0);

  // Actions started at an offset
  ctl_wr(CTL_REG_INT_FORCE | 16'd3, 32'h0000_0100);
  ctl_expect_status(32'h0000_0100, 32'h0000_0100, "after INT_FORCE at offset 3");
  ctl_wr(CTL_REG_INT_STAT | 16'd2, 32'h0000_0100);
  ctl_expect_status(32'd0, 32'h0000_0100, "after a W1C at offset 2");
  ctl_wr(CTL_REG_RESET | 16'd1, 32'd1);
  ctl_expect_reset_bits(3'b001, longint'(b_last_cyc), "receive reset written at offset 1");
  wait_cycles(CTL_RST_LEN + 8);

  // Window words written at an offset
  ctl_low_write(ctl_mast_reg(0, 1), 2, 32'h0012_3456, 32'h0012_3456, "mast entry 0 word 1");
  ctl_wr(ctl_mast_reg(0, 1), 32'd0);
  ctl_low_write(CTL_TRAIN_WINDOW + 16'(1024 * 2 + 4 * 7), 3, 32'h8765_4321, 32'h8765_4321,
                "training slot 2 word 7");
  ctl_low_write(ctl_coef_reg(1, 0, 0, 0, 0), 1, 32'h0001_2345, 32'h0001_2345,
                "coefficient of the shadow bank");
  ctl_wr(ctl_coef_reg(1, 0, 0, 0, 0), 32'd0);
  ctl_wr(ctl_coef_reg(0, 0, 0, 0, 0) | 16'd2, 32'd1, CTL_SLVERR);
  wait_cycles(20);
endtask

task automatic run_ctl_test(input string name, output bit found);
  found = 1;
  $display("[%0d] ctl: test %s starts", cyc_now(), name);
  case (name)
    "ctl_timed": ctl_test_timed();
    "ctl_nco_burst": ctl_test_nco_burst();
    "ctl_invalid": ctl_test_invalid();
    "ctl_same_ts": ctl_test_same_ts();
    "ctl_shadow": ctl_test_shadow();
    "ctl_shadow_bits": ctl_test_shadow_bits();
    "ctl_tsload": ctl_test_tsload();
    "ctl_tsload_lead": ctl_test_tsload_lead();
    "ctl_rst_n": ctl_test_rst_n(0);
    "ctl_rst_rinit": ctl_test_rst_n(1);
    "ctl_rst_pulse": ctl_test_rst_n(0, 1, 1);
    "ctl_rst_again": ctl_test_rst_again();
    "ctl_addr_low_bits": ctl_test_addr_low_bits();
    "ctl_rst_rx": ctl_test_rst_rx();
    "ctl_rst_tx": ctl_test_rst_tx();
    "ctl_rst_ctl": ctl_test_rst_ctl();
    "ctl_regs": ctl_test_regs();
    "ctl_reg_errors": ctl_test_reg_errors();
    "ctl_axi_order": ctl_test_axi_order();
    "ctl_w1c_collide": ctl_test_w1c_collide();
    "ctl_int_force": ctl_test_int_force();
    "ctl_irq": ctl_test_irq();
    "ctl_shadow_gen": ctl_test_shadow_gen();
    default: found = 0;
  endcase
  if (found) $display("[%0d] ctl: test %s body done", cyc_now(), name);
endtask
