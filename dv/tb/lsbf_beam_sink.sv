// Landshut-BF receive beam sink

module lsbf_beam_sink #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4,
    parameter int L_RX   = 28
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic            [   N_ELEM-1:0] s_elem_tvalid,
    input logic            [32*N_ELEM-1:0] s_elem_tdata,
    input logic            [   N_BEAM-1:0] m_beam_tvalid,
    input logic            [32*N_BEAM-1:0] m_beam_tdata,
    input logic            [64*N_BEAM-1:0] m_beam_tuser,
    input logic            [16*N_BEAM-1:0] m_beam_tid,
    input logic                            obs_started,
    input longint unsigned                 obs_cyc,
    input logic            [         63:0] obs_now,
    input int                              obs_epoch,
    input logic                            obs_rx_ok,
    input logic            [   N_ELEM-1:0] obs_elem_en,
    input logic            [ 4*N_ELEM-1:0] obs_skew,
    input logic            [32*N_ELEM-1:0] obs_dc,
    input logic            [18*N_ELEM-1:0] obs_gain_i,
    input logic            [18*N_ELEM-1:0] obs_gain_q,
    input logic                            obs_cnt_clr,
    input logic                            obs_map_push,
    input logic            [         63:0] obs_map_ts,
    input logic            [         31:0] obs_map_word,
    input logic                            obs_cancel,
    input logic            [         63:0] obs_cancel_now
);

  localparam int HIST = 64;
  localparam int CAP_MAX = 16384;
  localparam int MAP_MAX = 64;
  localparam int A_LEAD = 16;
  localparam int ERR_SHOWN = 20;
  localparam logic [31:0] MAP_RESET = 32'h0FE4_0FE4;

  // Sample history, indexed by cycle modulo HIST
  logic [N_ELEM-1:0] h_valid[HIST];
  bit h_rx_ok[HIST];
  int h_epoch[HIST];
  logic [63:0] h_now[HIST];
  longint unsigned h_cyc[HIST];
  bit h_rst_n[HIST];

  // Output counts and capture
  longint unsigned out_count[N_BEAM];
  bit capture_on = 0;
  int cap_n[N_BEAM];
  logic [31:0] cap_data[N_BEAM][CAP_MAX];
  logic [63:0] cap_tag[N_BEAM][CAP_MAX];
  longint unsigned cap_cyc[N_BEAM][CAP_MAX];

  // One-output-per-valid check and the beam map it follows
  bit check_on = 0;
  longint unsigned check_from = 0;
  longint unsigned checked = 0;
  logic [31:0] map_base = MAP_RESET;
  int map_n = 0;
  logic [63:0] map_ts[MAP_MAX];
  logic [31:0] map_word[MAP_MAX];

  // Ingest counters as the specification defines them
  int fs_cnt[N_ELEM];
  int sat_cnt[N_ELEM];
  int miss_cnt[N_ELEM];
  int valid_tags = 0;

  // A receive reset lets the sample already in the output register leave in its first cycle
  int prev_epoch = -1;
  bit prev_rst_n = 0;
  int out_epoch = -1;

  int errors = 0;
  int last_valid_cyc = -1000;

  initial begin
    for (int k = 0; k < HIST; k++) begin
      h_valid[k] = '0;
      h_rx_ok[k] = 0;
      h_epoch[k] = -1;
      h_now[k]   = '0;
      h_cyc[k]   = '1;
      h_rst_n[k] = 0;
    end
    for (int p = 0; p < N_BEAM; p++) begin
      out_count[p] = 0;
      cap_n[p] = 0;
    end
    clear_counters();
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= ERR_SHOWN) $error("[%0d] sink: %s", obs_cyc, msg);
  endfunction

  function automatic void clear_counters();
    for (int e = 0; e < N_ELEM; e++) begin
      fs_cnt[e]   = 0;
      sat_cnt[e]  = 0;
      miss_cnt[e] = 0;
    end
    valid_tags = 0;
  endfunction

  // Switch the check on or off from the next cycle on
  function automatic void set_check(bit on);
    check_on   = on;
    check_from = obs_cyc + 1;
    $display("[%0d] sink: one output per valid tag check %s", obs_cyc + 1, on ? "on" : "off");
  endfunction

  function automatic void start_capture();
    for (int p = 0; p < N_BEAM; p++) cap_n[p] = 0;
    capture_on = 1;
  endfunction

  function automatic void stop_capture();
    capture_on = 0;
  endfunction

  function automatic bit filled(longint unsigned c);
    return h_cyc[c%HIST] == c;
  endfunction

  // Per-element valid bits v_e for the tag of cycle i, and their OR
  function automatic bit tag_valid(longint unsigned i, output logic [N_ELEM-1:0] v);
    longint unsigned j;
    int s;
    v = '0;
    for (int e = 0; e < N_ELEM; e++) begin
      s = int'(obs_skew[4*e+:4]);
      if (obs_elem_en[e] && i >= longint'(s)) begin
        j = i - s;
        if (filled(
                j
            ) && h_valid[j%HIST][e] && h_rx_ok[j%HIST] && h_epoch[j%HIST] == h_epoch[i%HIST])
          v[e] = 1'b1;
      end
    end
    return |v;
  endfunction

  // Beam map in force for tag t, folding in the commands that have landed
  function automatic logic [31:0] map_for_tag(logic [63:0] t);
    int best;
    forever begin
      best = -1;
      for (int k = 0; k < map_n; k++)
      if (map_ts[k] <= t && (best < 0 || map_ts[k] < map_ts[best])) best = k;
      if (best < 0) break;
      map_base = map_word[best];
      for (int k = best; k < map_n - 1; k++) begin
        map_ts[k]   = map_ts[k+1];
        map_word[k] = map_word[k+1];
      end
      map_n--;
    end
    return map_base;
  endfunction

  // Count the ingest events of one sample
  function automatic void count_ingest(longint unsigned c);
    logic [N_ELEM-1:0] v;
    logic signed [15:0] xi, xq, dci, dcq;
    logic signed [17:0] gi, gq;
    longint di, dq, pi, pq, yi, yq;
    bit any;

    for (int e = 0; e < N_ELEM; e++) begin
      if (obs_elem_en[e] && s_elem_tvalid[e] && obs_rx_ok) begin
        xi = s_elem_tdata[32*e+:16];
        xq = s_elem_tdata[32*e+16+:16];
        if (xi == -32768 || xi == 32767 || xq == -32768 || xq == 32767)
          fs_cnt[e] = (fs_cnt[e] < 65535) ? fs_cnt[e] + 1 : fs_cnt[e];
        dci = obs_dc[32*e+:16];
        dcq = obs_dc[32*e+16+:16];
        gi  = obs_gain_i[18*e+:18];
        gq  = obs_gain_q[18*e+:18];
        di  = longint'(xi) - longint'(dci);
        dq  = longint'(xq) - longint'(dcq);
        pi  = di * longint'(gi) - dq * longint'(gq);
        pq  = di * longint'(gq) + dq * longint'(gi);
        yi  = (pi + 32768) >>> 16;
        yq  = (pq + 32768) >>> 16;
        if (yi > 32767 || yi < -32768 || yq > 32767 || yq < -32768)
          sat_cnt[e] = (sat_cnt[e] < 65535) ? sat_cnt[e] + 1 : sat_cnt[e];
      end
    end

    any = tag_valid(c, v);
    if (any) begin
      valid_tags++;
      for (int e = 0; e < N_ELEM; e++)
      if (obs_elem_en[e] && !v[e])
        miss_cnt[e] = (miss_cnt[e] < 65535) ? miss_cnt[e] + 1 : miss_cnt[e];
    end
  endfunction

  // Sample every cycle on the rising edge, when the logger's view of it is stable
  always @(posedge clk) begin
    longint unsigned c;
    longint unsigned i;
    logic [N_ELEM-1:0] v;
    logic [31:0] map;
    logic [63:0] tag;
    bit tag_ok;
    bit expect_valid;
    bit same_epoch;

    if (obs_started) begin
      c = obs_cyc;
      h_valid[c%HIST] = s_elem_tvalid;
      h_rx_ok[c%HIST] = obs_rx_ok;
      h_epoch[c%HIST] = obs_epoch;
      h_now[c%HIST] = obs_now;
      h_cyc[c%HIST] = c;
      h_rst_n[c%HIST] = rst_n;
      if (|(s_elem_tvalid & obs_elem_en)) last_valid_cyc = int'(c);

      // Follow the beam-map commands
      if (!rst_n) begin
        map_base = MAP_RESET;
        map_n = 0;
      end
      if (obs_cancel) begin
        for (int k = 0; k < map_n; k++) begin
          if (map_ts[k] - A_LEAD > obs_cancel_now) begin
            for (int m = k; m < map_n - 1; m++) begin
              map_ts[m]   = map_ts[m+1];
              map_word[m] = map_word[m+1];
            end
            map_n--;
            k--;
          end
        end
      end
      if (obs_map_push && rst_n) begin
        if (map_n < MAP_MAX) begin
          map_ts[map_n]   = obs_map_ts;
          map_word[map_n] = obs_map_word;
          map_n++;
        end else begin
          fail("too many beam-map commands in flight");
        end
      end

      // Ingest counters
      if (obs_cnt_clr) clear_counters();
      else if (rst_n) count_ingest(c);
      else clear_counters();

      // Outputs of this cycle
      tag_ok = (c >= L_RX) && filled(c - L_RX);
      i = c - L_RX;
      tag = tag_ok ? h_now[i%HIST] : '0;
      out_epoch = (obs_epoch != prev_epoch && rst_n && prev_rst_n) ? prev_epoch : obs_epoch;
      prev_epoch = obs_epoch;
      prev_rst_n = rst_n;
      same_epoch = tag_ok && h_epoch[i%HIST] == out_epoch;
      map = (tag_ok && rst_n) ? map_for_tag(tag) : map_base;

      for (int p = 0; p < N_BEAM; p++) begin
        if (m_beam_tvalid[p] === 1'b1) begin
          out_count[p]++;
          if (capture_on && cap_n[p] < CAP_MAX) begin
            cap_data[p][cap_n[p]] = m_beam_tdata[32*p+:32];
            cap_tag[p][cap_n[p]]  = m_beam_tuser[64*p+:64];
            cap_cyc[p][cap_n[p]]  = c;
            cap_n[p]++;
          end
          if (!tag_ok) fail($sformatf("port %0d output with no input %0d cycles earlier", p, L_RX));
          else if (m_beam_tuser[64*p+:64] !== tag)
            fail($sformatf(
                 "port %0d tuser %0h, the tag presented %0d cycles earlier is %0h",
                 p,
                 m_beam_tuser[64*p+:64],
                 L_RX,
                 tag
                 ));
        end else if (m_beam_tvalid[p] !== 1'b0) begin
          fail($sformatf("port %0d tvalid is %b", p, m_beam_tvalid[p]));
        end
      end

      // One output per valid tag on every enabled port
      if (check_on && rst_n && tag_ok && i >= check_from) begin
        checked++;
        expect_valid = same_epoch && tag_valid(i, v);
        for (int p = 0; p < N_BEAM; p++) begin
          if ((expect_valid && map[8+p]) !== m_beam_tvalid[p])
            fail($sformatf(
                 "port %0d tvalid %b for tag %0h, expected %b (V %b, port enabled %b)",
                 p,
                 m_beam_tvalid[p],
                 tag,
                 expect_valid && map[8+p],
                 expect_valid,
                 map[8+p]
                 ));
          else if (m_beam_tvalid[p] && m_beam_tid[16*p+:8] !== 8'(map[2*p+:2]))
            fail(
                $sformatf(
                "port %0d tid beam %0d, the map names beam %0d", p, m_beam_tid[16*p+:8], map[2*p+:2]
                ));
        end
      end
    end
  end

  // Print a summary, and fail once more if errors were not all shown
  function automatic void report();
    string counts = "";
    for (int p = 0; p < N_BEAM; p++) counts = {counts, $sformatf(" %0d", out_count[p])};
    $display("sink: outputs per port%s, %0d cycles checked, %0d errors", counts, checked, errors);
    if (errors > ERR_SHOWN)
      $error("sink: %0d errors in all, the first %0d shown", errors, ERR_SHOWN);
  endfunction

endmodule
