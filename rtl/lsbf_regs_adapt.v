// Adaptive loop registers

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_adapt #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                win_req,
    input  wire                                win_we,
    // Byte lane bits are zero on the register bus
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `LSBF_ADDR_W-1:0] win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `LSBF_DATA_W-1:0] win_wdata,
    input  wire [            `LSBF_DATA_W-1:0] win_wmask,
    output wire                                win_ack,
    output wire [            `LSBF_DATA_W-1:0] win_rdata,
    output wire                                win_err,
    output wire [         `LSBF_SPACING_W-1:0] cfg_train_spacing,
    output wire [            `LSBF_LOAD_W-1:0] cfg_load,
    output wire [             `LSBF_QTH_W-1:0] cfg_q_thresh,
    output wire [         `LSBF_PEAK_TH_W-1:0] cfg_peak_thresh,
    output wire [        `LSBF_TX_LEVEL_W-1:0] cfg_tx_level,
    output wire [          `LSBF_FS_REF_W-1:0] cfg_fs_ref,
    output wire [               32*N_BEAM-1:0] cfg_train_offset,
    output wire [`LSBF_TRAIN_LEN_W*N_BEAM-1:0] cfg_train_len,
    output wire [      `LSBF_LAG_W*N_BEAM-1:0] cfg_train_lag,
    output wire [                  N_BEAM-1:0] cfg_train_lag_set,
    output wire [   `LSBF_STRIDE_W*N_BEAM-1:0] cfg_train_stride,
    output wire [                  N_BEAM-1:0] cfg_train_en,
    output wire [                  N_BEAM-1:0] cfg_steer_only,
    output wire [      `LSBF_DIR_W*N_BEAM-1:0] cfg_dir_u,
    output wire [      `LSBF_DIR_W*N_BEAM-1:0] cfg_dir_v,
    output wire [  `LSBF_CARRIER_W*N_BEAM-1:0] cfg_carrier,
    output wire [                  N_BEAM-1:0] resteer_sw,
    output wire [      `LSBF_POS_W*N_ELEM-1:0] cfg_pos_x,
    output wire [      `LSBF_POS_W*N_ELEM-1:0] cfg_pos_y,
    input  wire [      `LSBF_LAG_W*N_BEAM-1:0] track_lag,
    input  wire [      `LSBF_LAG_W*N_BEAM-1:0] peak_lag,
    input  wire [                  N_BEAM-1:0] peak_detect,
    input  wire [                  N_BEAM-1:0] train_busy,
    input  wire [      `LSBF_EXP_W*N_BEAM-1:0] h_exp,
    input  wire [      `LSBF_EXP_W*N_BEAM-1:0] w_exp,
    input  wire [     `LSBF_FREQ_W*N_BEAM-1:0] resid_freq,
    input  wire [      `LSBF_PHI_W*N_BEAM-1:0] phi_meas1,
    input  wire [      `LSBF_PHI_W*N_BEAM-1:0] phi_meas2,
    input  wire [    `LSBF_PHASE_W*N_BEAM-1:0] theta_ref,
    output wire                                reg_h_rd_en,
    output wire [                         1:0] reg_h_rd_beam,
    output wire [                         4:0] reg_h_rd_elem,
    input  wire [       `LSBF_MANT_CPLX_W-1:0] reg_h_rd_data,
    output wire                                reg_w_rd_en,
    output wire [                         1:0] reg_w_rd_beam,
    output wire [                         4:0] reg_w_rd_elem,
    input  wire [       `LSBF_MANT_CPLX_W-1:0] reg_w_rd_data,
    input  wire                                sol_valid,
    input  wire [        `LSBF_BEAM_IDX_W-1:0] sol_beam,
    input  wire                                sol_fallback,
    input  wire                                sol_weak
);

  localparam DW = `LSBF_DATA_W;
  localparam LW = `LSBF_TRAIN_LEN_W;
  localparam GW = `LSBF_LAG_W;
  localparam SW = `LSBF_STRIDE_W;
  localparam VW = `LSBF_DIR_W;
  localparam CW = `LSBF_CARRIER_W;
  localparam PW = `LSBF_POS_W;
  localparam EW = `LSBF_EXP_W;
  localparam MW = `LSBF_MANT_W;
  localparam XW = `LSBF_MANT_CPLX_W;
  localparam FW = `LSBF_FREQ_W;
  localparam HW = `LSBF_PHI_W;
  localparam BI = `LSBF_BEAM_IDX_W;
  localparam EI = `LSBF_ELEM_IDX_W;
  localparam [63:0] ELEM_WIDE = ~(64'hFFFF_FFFF_FFFF_FFFF << N_ELEM);
  localparam [31:0] ELEM_ONES = ELEM_WIDE[31:0];
  localparam [7:0] BEAM_WIDE = ~(8'hFF << N_BEAM);
  localparam [3:0] BEAM_ONES = BEAM_WIDE[3:0];
  localparam [DW-1:0] CFG_MASK = `LSBF_TRAIN_CFG_MASK;
  localparam [DW-1:0] CFG_RESET = `LSBF_TRAIN_CFG_RESET;
  localparam [LW-1:0] LEN_MAX = `LSBF_SLOT_LEN;
  localparam [SW-1:0] STRIDE_MIN = `LSBF_STRIDE_MIN;

  // Reset positions place a half-wavelength line centred on the origin
  // The upper bits of the integer are unused by design
  /* verilator lint_off UNUSEDSIGNAL */
  function [PW-1:0] pos_reset;
    input integer element;
    integer value;
    begin
      value = element * 2048 - (N_ELEM - 1) * 1024;
      pos_reset = value[PW-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Latch the request in its first cycle, answer in the second
  // A channel vector or weight read waits two more cycles for its holder's
  // read port.
  reg           pend_reg;
  reg           hw_rd_reg;
  reg           hw_wait_reg;
  reg           hw_weight_reg;
  reg           hw_q_reg;
  reg  [BI-1:0] hw_beam_reg;
  reg  [EI-1:0] hw_elem_reg;
  reg           we_reg;
  reg           err_reg;
  reg  [DW-1:0] rdata_reg;
  reg  [DW-1:0] wdata_reg;
  reg  [DW-1:0] wmask_reg;
  reg  [   2:0] kind_reg;
  reg  [   7:0] offset_reg;
  reg  [EI-1:0] index_reg;

  wire          start = win_req && !pend_reg && !hw_rd_reg && !hw_wait_reg;

  // Decode the window
  localparam KIND_GLB = 3'd0;
  localparam KIND_BEAM = 3'd1;
  localparam KIND_ELEM = 3'd2;
  localparam KIND_HW = 3'd3;
  localparam KIND_NONE = 3'd4;

  wire          is_glb = win_addr[`LSBF_WIN_GLB_BITS] == `LSBF_WIN_GLB;
  wire          is_beam = win_addr[`LSBF_WIN_BEAM_BITS] == `LSBF_WIN_BEAM;
  wire          is_elem = win_addr[`LSBF_WIN_ELEM_BITS] == `LSBF_WIN_ELEM;
  wire          is_hw = win_addr[`LSBF_WIN_HW_BITS] == `LSBF_WIN_HW;

  reg  [   2:0] kind;
  reg  [   7:0] offset;
  reg  [EI-1:0] index;

  always @* begin
    kind   = KIND_NONE;
    offset = win_addr[7:0];
    index  = {EI{1'b0}};
    if (is_glb) begin
      kind = KIND_GLB;
    end else if (is_beam) begin
      kind   = KIND_BEAM;
      offset = {2'b00, win_addr[`LSBF_ADDR_BEAM_OFF]};
      index  = {{(EI - BI) {1'b0}}, win_addr[`LSBF_ADDR_BEAM_IDX]};
    end else if (is_elem) begin
      kind   = KIND_ELEM;
      offset = {2'b00, win_addr[`LSBF_ADDR_ELEM_OFF]};
      index  = win_addr[`LSBF_ADDR_ELEM_IDX];
    end else if (is_hw) begin
      kind = KIND_HW;
    end
  end

  // Hold settings
  reg     [ `LSBF_SPACING_W-1:0] spacing_reg;
  reg     [    `LSBF_LOAD_W-1:0] load_reg;
  reg     [     `LSBF_QTH_W-1:0] qth_reg;
  reg     [ `LSBF_PEAK_TH_W-1:0] peak_th_reg;
  reg     [`LSBF_TX_LEVEL_W-1:0] tx_level_reg;
  reg     [  `LSBF_FS_REF_W-1:0] fs_ref_reg;
  reg     [       32*N_BEAM-1:0] offset_cfg_reg;
  reg     [       DW*N_BEAM-1:0] train_cfg_reg;
  reg     [       DW*N_BEAM-1:0] dir_reg;
  reg     [       CW*N_BEAM-1:0] carrier_reg;
  reg     [          N_BEAM-1:0] lag_set_reg;
  reg     [          N_BEAM-1:0] resteer_reg;
  reg     [          N_BEAM-1:0] weak_reg;
  reg     [          N_BEAM-1:0] fallback_reg;
  reg     [       DW*N_ELEM-1:0] pos_reg;

  // Select the addressed beam and element
  reg     [              DW-1:0] sel_offset;
  reg     [              DW-1:0] sel_cfg;
  reg     [              DW-1:0] sel_dir;
  reg     [              CW-1:0] sel_carrier;
  reg     [              DW-1:0] sel_stat;
  reg     [              FW-1:0] sel_resid;
  reg     [              DW-1:0] sel_phi;
  reg     [              DW-1:0] sel_theta;
  reg     [              DW-1:0] sel_pos;
  integer                        b;
  integer                        e;

  wire    [              BI-1:0] hw_beam = win_addr[`LSBF_ADDR_HW_BEAM];
  wire    [              EI-1:0] hw_elem = win_addr[`LSBF_ADDR_HW_ELEM];

  always @* begin
    sel_offset  = {DW{1'b0}};
    sel_cfg     = {DW{1'b0}};
    sel_dir     = {DW{1'b0}};
    sel_carrier = {CW{1'b0}};
    sel_stat    = {DW{1'b0}};
    sel_resid   = {FW{1'b0}};
    sel_phi     = {DW{1'b0}};
    sel_theta   = {DW{1'b0}};
    sel_pos     = {DW{1'b0}};
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (index[BI-1:0] == b[BI-1:0]) begin
        sel_offset = offset_cfg_reg[b*32+:32];
        sel_cfg = train_cfg_reg[b*DW+:DW];
        sel_dir = dir_reg[b*DW+:DW];
        sel_carrier = carrier_reg[b*CW+:CW];
        sel_resid = resid_freq[b*FW+:FW];
        sel_phi = {phi_meas2[b*HW+:HW], phi_meas1[b*HW+:HW]};
        sel_theta = theta_ref[b*DW+:DW];
        sel_stat = {
          w_exp[b*EW+:EW],
          h_exp[b*EW+:EW],
          4'd0,
          train_busy[b],
          fallback_reg[b],
          weak_reg[b],
          peak_detect[b],
          peak_lag[b*GW+:GW],
          track_lag[b*GW+:GW]
        };
      end
    end
    for (e = 0; e < N_ELEM; e = e + 1) begin
      if (index == e[EI-1:0]) sel_pos = pos_reg[e*DW+:DW];
    end
  end

  // Select the addressed register
  reg          mapped;
  reg          read_only;
  reg [DW-1:0] word;

  always @* begin
    mapped    = 1'b0;
    read_only = 1'b0;
    word      = {DW{1'b0}};
    case (kind)
      KIND_GLB: begin
        mapped = 1'b1;
        case (offset)
          `LSBF_REG_TRAIN_SPACING: word = spacing_reg;
          `LSBF_REG_LOAD:          word[`LSBF_LOAD_W-1:0] = load_reg;
          `LSBF_REG_Q_THRESH:      word[`LSBF_QTH_W-1:0] = qth_reg;
          `LSBF_REG_PEAK_THRESH:   word[`LSBF_PEAK_TH_W-1:0] = peak_th_reg;
          `LSBF_REG_TX_LEVEL:      word[`LSBF_TX_LEVEL_W-1:0] = tx_level_reg;
          `LSBF_REG_FS_REF:        word[`LSBF_FS_REF_W-1:0] = fs_ref_reg;
          default:                 mapped = 1'b0;
        endcase
      end
      KIND_BEAM: begin
        mapped = BEAM_ONES[index[BI-1:0]];
        case (offset[5:0])
          `LSBF_BREG_TRAIN_OFFSET: word = sel_offset;
          `LSBF_BREG_TRAIN_CFG:    word = sel_cfg;
          `LSBF_BREG_DIR:          word = sel_dir;
          `LSBF_BREG_CARRIER:      word[CW-1:0] = sel_carrier;
          `LSBF_BREG_TRAIN_CTRL:   word = {DW{1'b0}};
          `LSBF_BREG_TRAIN_STAT: begin
            word = sel_stat;
            read_only = 1'b1;
          end
          `LSBF_BREG_RESID_FREQ: begin
            word = sel_resid;
            read_only = 1'b1;
          end
          `LSBF_BREG_PHI_MEAS: begin
            word = sel_phi;
            read_only = 1'b1;
          end
          `LSBF_BREG_THETA_REF: begin
            word = sel_theta;
            read_only = 1'b1;
          end
          default:                 mapped = 1'b0;
        endcase
      end
      KIND_ELEM: begin
        mapped = ELEM_ONES[index] && offset[5:0] == `LSBF_EREG_POS;
        word   = sel_pos;
      end
      KIND_HW: begin
        mapped = BEAM_ONES[hw_beam] && ELEM_ONES[hw_elem] && !win_we;
      end
      default: mapped = 1'b0;
    endcase
  end

  // Refuse training windows the correlator cannot run
  wire [LW-1:0] len_new =
  `LSBF_MERGE(sel_cfg[`LSBF_TRAIN_CFG_LEN], win_wdata[`LSBF_TRAIN_CFG_LEN],
              win_wmask[`LSBF_TRAIN_CFG_LEN])
  ;
  wire [SW-1:0] stride_new =
  `LSBF_MERGE(sel_cfg[`LSBF_TRAIN_CFG_STRIDE], win_wdata[`LSBF_TRAIN_CFG_STRIDE],
              win_wmask[`LSBF_TRAIN_CFG_STRIDE])
  ;
  wire cfg_bad = kind == KIND_BEAM && offset[5:0] == `LSBF_BREG_TRAIN_CFG && win_we &&
      (len_new == {LW{1'b0}} || len_new > LEN_MAX || stride_new < STRIDE_MIN);
  wire bad = !mapped || cfg_bad;
  wire hw_read = kind == KIND_HW && !bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg    <= 1'b0;
      hw_rd_reg   <= 1'b0;
      hw_wait_reg <= 1'b0;
    end else begin
      hw_rd_reg   <= start && hw_read;
      hw_wait_reg <= hw_rd_reg;
      pend_reg    <= (start && !hw_read) || hw_wait_reg;
    end
  end

  // Read one element from the unit that holds it
  wire [XW-1:0] hw_data = hw_weight_reg ? reg_w_rd_data : reg_h_rd_data;
  wire [MW-1:0] hw_part = hw_q_reg ? hw_data[XW-1:MW] : hw_data[MW-1:0];

  always @(posedge clk) begin
    if (start) begin
      hw_weight_reg <= win_addr[`LSBF_ADDR_HW_WEIGHT];
      hw_q_reg      <= win_addr[`LSBF_ADDR_HW_Q];
      hw_beam_reg   <= hw_beam;
      hw_elem_reg   <= hw_elem;
    end
  end

  assign reg_h_rd_en   = hw_rd_reg && !hw_weight_reg;
  assign reg_h_rd_beam = hw_beam_reg;
  assign reg_h_rd_elem = hw_elem_reg;
  assign reg_w_rd_en   = hw_rd_reg && hw_weight_reg;
  assign reg_w_rd_beam = hw_beam_reg;
  assign reg_w_rd_elem = hw_elem_reg;

  always @(posedge clk) begin
    if (start) begin
      we_reg     <= win_we;
      err_reg    <= bad;
      rdata_reg  <= (win_we || bad) ? {DW{1'b0}} : word;
      wdata_reg  <= win_wdata;
      wmask_reg  <= win_wmask;
      kind_reg   <= read_only ? KIND_NONE : kind;
      offset_reg <= offset;
      index_reg  <= index;
    end
    if (hw_wait_reg) rdata_reg <= {{(DW - MW) {hw_part[MW-1]}}, hw_part};
  end

  // Apply writes in the acknowledge cycle
  wire wr = pend_reg && we_reg && !err_reg;
  wire wr_glb = wr && kind_reg == KIND_GLB;
  wire wr_beam = wr && kind_reg == KIND_BEAM;
  wire wr_elem = wr && kind_reg == KIND_ELEM;
  integer u;

  always @(posedge clk) begin
    if (!rst_n) begin
      spacing_reg  <= `LSBF_TRAIN_SPACING_RESET;
      load_reg     <= `LSBF_LOAD_RESET;
      qth_reg      <= `LSBF_Q_THRESH_RESET;
      peak_th_reg  <= `LSBF_PEAK_THRESH_RESET;
      tx_level_reg <= `LSBF_TX_LEVEL_RESET;
      fs_ref_reg   <= `LSBF_FS_REF_RESET;
      lag_set_reg  <= {N_BEAM{1'b0}};
      resteer_reg  <= {N_BEAM{1'b0}};
      for (u = 0; u < N_BEAM; u = u + 1) begin
        offset_cfg_reg[u*32+:32] <= 32'd0;
        train_cfg_reg[u*DW+:DW]  <= CFG_RESET;
        dir_reg[u*DW+:DW]        <= {DW{1'b0}};
        carrier_reg[u*CW+:CW]    <= `LSBF_CARRIER_RESET;
      end
      for (u = 0; u < N_ELEM; u = u + 1) begin
        pos_reg[u*DW+:DW] <= {{PW{1'b0}}, pos_reset(u)};
      end
    end else begin
      lag_set_reg <= {N_BEAM{1'b0}};
      resteer_reg <= {N_BEAM{1'b0}};

      if (wr_glb) begin
        case (offset_reg)
          `LSBF_REG_TRAIN_SPACING: spacing_reg <= `LSBF_MERGE(spacing_reg, wdata_reg, wmask_reg);
          `LSBF_REG_LOAD: begin
            load_reg <= `LSBF_MERGE(load_reg, wdata_reg[`LSBF_LOAD_W-1:0],
                                    wmask_reg[`LSBF_LOAD_W-1:0]);
          end
          `LSBF_REG_Q_THRESH: begin
            qth_reg <= `LSBF_MERGE(qth_reg, wdata_reg[`LSBF_QTH_W-1:0], wmask_reg[`LSBF_QTH_W-1:0]);
          end
          `LSBF_REG_PEAK_THRESH: begin
            peak_th_reg <= `LSBF_MERGE(peak_th_reg, wdata_reg[`LSBF_PEAK_TH_W-1:0],
                                       wmask_reg[`LSBF_PEAK_TH_W-1:0]);
          end
          `LSBF_REG_TX_LEVEL: begin
            tx_level_reg <= `LSBF_MERGE(tx_level_reg, wdata_reg[`LSBF_TX_LEVEL_W-1:0],
                                        wmask_reg[`LSBF_TX_LEVEL_W-1:0]);
          end
          `LSBF_REG_FS_REF: begin
            fs_ref_reg <= `LSBF_MERGE(fs_ref_reg, wdata_reg[`LSBF_FS_REF_W-1:0],
                                      wmask_reg[`LSBF_FS_REF_W-1:0]);
          end
          default: ;
        endcase
      end

      for (u = 0; u < N_BEAM; u = u + 1) begin
        if (wr_beam && index_reg[BI-1:0] == u[BI-1:0]) begin
          case (offset_reg[5:0])
            `LSBF_BREG_TRAIN_OFFSET: begin
              offset_cfg_reg[u*32+:32] <= `LSBF_MERGE(offset_cfg_reg[u*32+:32], wdata_reg,
                                                      wmask_reg);
            end
            `LSBF_BREG_TRAIN_CFG: begin
              train_cfg_reg[u*DW+:DW] <=
              `LSBF_MERGE(train_cfg_reg[u*DW+:DW], wdata_reg, wmask_reg)
              & CFG_MASK;
              lag_set_reg[u] <= wmask_reg[`LSBF_TRAIN_CFG_LAG] != {GW{1'b0}};
            end
            `LSBF_BREG_DIR:
            dir_reg[u*DW+:DW] <= `LSBF_MERGE(dir_reg[u*DW+:DW], wdata_reg, wmask_reg);
            `LSBF_BREG_CARRIER: begin
              carrier_reg[u*CW+:CW] <= `LSBF_MERGE(carrier_reg[u*CW+:CW], wdata_reg[CW-1:0],
                                                   wmask_reg[CW-1:0]);
            end
            `LSBF_BREG_TRAIN_CTRL: begin
              resteer_reg[u] <= wdata_reg[`LSBF_TRAIN_CTRL_RESTEER] &&
                  wmask_reg[`LSBF_TRAIN_CTRL_RESTEER];
            end
            default: ;
          endcase
        end
      end

      for (u = 0; u < N_ELEM; u = u + 1) begin
        if (wr_elem && index_reg == u[EI-1:0]) begin
          pos_reg[u*DW+:DW] <= `LSBF_MERGE(pos_reg[u*DW+:DW], wdata_reg, wmask_reg);
        end
      end
    end
  end

  // Keep the quality flags of each beam's last result
  always @(posedge clk) begin
    if (!rst_n) begin
      weak_reg     <= {N_BEAM{1'b0}};
      fallback_reg <= {N_BEAM{1'b0}};
    end else begin
      for (u = 0; u < N_BEAM; u = u + 1) begin
        if (sol_valid && sol_beam == u[BI-1:0]) begin
          weak_reg[u]     <= sol_weak;
          fallback_reg[u] <= sol_fallback;
        end
      end
    end
  end

  // Drive settings
  genvar g;
  generate
    for (g = 0; g < N_BEAM; g = g + 1) begin : g_beam
      assign cfg_train_len[g*LW+:LW] = train_cfg_reg[g*DW+0+:LW];
      assign cfg_train_lag[g*GW+:GW] = train_cfg_reg[g*DW+12+:GW];
      assign cfg_train_stride[g*SW+:SW] = train_cfg_reg[g*DW+16+:SW];
      assign cfg_train_en[g] = train_cfg_reg[g*DW+`LSBF_TRAIN_CFG_EN];
      assign cfg_steer_only[g] = train_cfg_reg[g*DW+`LSBF_TRAIN_CFG_STEER];
      assign cfg_dir_u[g*VW+:VW] = dir_reg[g*DW+:VW];
      assign cfg_dir_v[g*VW+:VW] = dir_reg[g*DW+VW+:VW];
    end
    for (g = 0; g < N_ELEM; g = g + 1) begin : g_elem
      assign cfg_pos_x[g*PW+:PW] = pos_reg[g*DW+:PW];
      assign cfg_pos_y[g*PW+:PW] = pos_reg[g*DW+PW+:PW];
    end
  endgenerate

  assign cfg_train_spacing = spacing_reg;
  assign cfg_load          = load_reg;
  assign cfg_q_thresh      = qth_reg;
  assign cfg_peak_thresh   = peak_th_reg;
  assign cfg_tx_level      = tx_level_reg;
  assign cfg_fs_ref        = fs_ref_reg;
  assign cfg_train_offset  = offset_cfg_reg;
  assign cfg_train_lag_set = lag_set_reg;
  assign cfg_carrier       = carrier_reg;
  assign resteer_sw        = resteer_reg;
  assign win_ack           = pend_reg;
  assign win_rdata         = rdata_reg;
  assign win_err           = err_reg;

endmodule
