// Landshut-BF register map

`ifndef LSBF_REGMAP_VH
`define LSBF_REGMAP_VH

// Address windows, matched on the upper address bits
`define LSBF_WIN_GLB_BITS 15:8
`define LSBF_WIN_GLB 8'h00
`define LSBF_WIN_BEAM_BITS 15:8
`define LSBF_WIN_BEAM 8'h01
`define LSBF_WIN_ELEM_BITS 15:11
`define LSBF_WIN_ELEM 5'b0_0001
`define LSBF_WIN_COEF_BITS 15:14
`define LSBF_WIN_COEF 2'b01

// Window bases and strides
`define LSBF_BEAM_BASE 16'h0100
`define LSBF_BEAM_STRIDE 16'h0040
`define LSBF_ELEM_BASE 16'h0800
`define LSBF_ELEM_STRIDE 16'h0040
`define LSBF_COEF_BASE 16'h4000
`define LSBF_COEF_BANK_STRIDE 16'h2000
`define LSBF_COEF_BEAM_STRIDE 16'h0800
`define LSBF_COEF_ELEM_STRIDE 16'h0040
`define LSBF_COEF_TAP_STRIDE 16'h0008
`define LSBF_COEF_Q_OFFSET 16'h0004

// Address fields
`define LSBF_ADDR_WORD 15:2
`define LSBF_ADDR_GLB_OFF 7:0
`define LSBF_ADDR_BEAM_IDX 7:6
`define LSBF_ADDR_BEAM_OFF 5:0
`define LSBF_ADDR_ELEM_IDX 10:6
`define LSBF_ADDR_ELEM_OFF 5:0
`define LSBF_ADDR_COEF_BANK 13
`define LSBF_ADDR_COEF_BEAM 12:11
`define LSBF_ADDR_COEF_ELEM 10:6
`define LSBF_ADDR_COEF_TAP 5:3
`define LSBF_ADDR_COEF_Q 2
`define LSBF_BEAM_IDX_W 2
`define LSBF_ELEM_IDX_W 5
`define LSBF_TAP_IDX_W 3

// Global registers, byte offsets
`define LSBF_REG_ID 8'h00
`define LSBF_REG_VERSION 8'h04
`define LSBF_REG_CAP0 8'h08
`define LSBF_REG_CAP1 8'h0C
`define LSBF_REG_CTRL 8'h10
`define LSBF_REG_RESET 8'h14
`define LSBF_REG_CMD 8'h18
`define LSBF_REG_INT_STAT 8'h20
`define LSBF_REG_INT_STAT_EN 8'h24
`define LSBF_REG_INT_SIG_EN 8'h28
`define LSBF_REG_INT_FORCE 8'h2C
`define LSBF_REG_TS_NOW_LO 8'h30
`define LSBF_REG_TS_NOW_HI 8'h34
`define LSBF_REG_TS_LOAD_LO 8'h38
`define LSBF_REG_TS_LOAD_HI 8'h3C
`define LSBF_REG_FRAME_LEN 8'h40
`define LSBF_REG_FRAME_NEXT_LO 8'h44
`define LSBF_REG_FRAME_NEXT_HI 8'h48
`define LSBF_REG_ELEM_EN 8'h4C
`define LSBF_REG_CMD_TS_LO 8'h50
`define LSBF_REG_CMD_TS_HI 8'h54
`define LSBF_REG_CMD_ARG0 8'h58
`define LSBF_REG_CMD_ARG1 8'h5C
`define LSBF_REG_CMD_CTRL 8'h60
`define LSBF_REG_CMD_PUSH 8'h64
`define LSBF_REG_SEQ_STATUS 8'h68
`define LSBF_REG_LATE_TS_LO 8'h6C
`define LSBF_REG_LATE_TS_HI 8'h70
`define LSBF_REG_LATE_CMD 8'h74
`define LSBF_REG_LAST_INS_NOW_LO 8'h78
`define LSBF_REG_LAST_INS_NOW_HI 8'h7C
`define LSBF_REG_LAST_INS_T_LO 8'h80
`define LSBF_REG_LAST_INS_T_HI 8'h84
`define LSBF_REG_CANCEL_CNT 8'h88
`define LSBF_REG_SHADOW_CTRL 8'h8C
`define LSBF_REG_SHADOW_STATE 8'h90
`define LSBF_REG_BEAM_MAP 8'h94

// Per-beam registers, byte offsets within a beam
`define LSBF_BREG_NCO_FREQ 6'h00
`define LSBF_BREG_NCO_RATE 6'h04
`define LSBF_BREG_NCO_PHASE 6'h08
`define LSBF_BREG_BEAM_CFG 6'h0C
`define LSBF_BREG_SHIFT0 6'h10
`define LSBF_BREG_SHIFT1 6'h14
`define LSBF_BREG_OUT_SAT_CNT 6'h18

// Per-element registers, byte offsets within an element
`define LSBF_EREG_DC 6'h00
`define LSBF_EREG_GAIN_I 6'h04
`define LSBF_EREG_GAIN_Q 6'h08
`define LSBF_EREG_SKEW 6'h0C
`define LSBF_EREG_FS_CNT 6'h10
`define LSBF_EREG_SAT_CNT 6'h14
`define LSBF_EREG_MISS_CNT 6'h18
`define LSBF_EREG_TX_CAL_I 6'h1C
`define LSBF_EREG_TX_CAL_Q 6'h20

// CAP0 and CAP1
`define LSBF_CAP0_N_ELEM 5:0
`define LSBF_CAP0_N_BEAM 10:8
`define LSBF_CAP0_N_TAP 14:12
`define LSBF_CAP0_N_MAST 24:16
`define LSBF_CAP1_L_RX 7:0
`define LSBF_CAP1_L_TX 15:8
`define LSBF_CAP1_D_MIN 23:16
`define LSBF_CAP1_A 31:24

// CTRL
`define LSBF_CTRL_MASK 32'h0000_0006
`define LSBF_CTRL_TX_EN 1
`define LSBF_CTRL_AUTO 2

// RESET
`define LSBF_RESET_RX 0
`define LSBF_RESET_TX 1
`define LSBF_RESET_CTL 2

// CMD
`define LSBF_CMD_TS_LOAD_ARM 0
`define LSBF_CMD_CNT_CLR 1

// CMD_CTRL and CMD_PUSH
`define LSBF_CMD_CTRL_KIND 1:0
`define LSBF_CMD_CTRL_BEAM 5:4
`define LSBF_CMD_CTRL_IMM 8
`define LSBF_CMD_CTRL_MASK 32'h0000_0133
`define LSBF_CMD_PUSH_PUSH 0

// SEQ_STATUS
`define LSBF_SEQ_STATUS_COUNT 4:0
`define LSBF_SEQ_STATUS_REFUSED 8
`define LSBF_SEQ_STATUS_REASON 11:9

// LATE_CMD, laid out as the sequencer's late record
`define LSBF_LATE_CMD_KIND 1:0
`define LSBF_LATE_CMD_BEAM 5:4
`define LSBF_LATE_CMD_IMM 8
`define LSBF_LATE_CMD_SRC 17:16
`define LSBF_LATE_CMD_W 18
`define LSBF_LATE_CMD_MASK 18'h3_0133

// CANCEL_CNT
`define LSBF_CANCEL_CNT_W 16

// BEAM_MAP fields
`define LSBF_MAP_RX_EN_LSB 8
`define LSBF_MAP_TX_MAP_LSB 16
`define LSBF_MAP_TX_EN_LSB 24

// SHADOW_CTRL and SHADOW_STATE

`define LSBF_SHADOW_CTRL_READY 3:0
`define LSBF_SHADOW_CTRL_DISCARD 11:8
`define LSBF_SHADOW_STATE_MASTER_LSB 16

// BEAM_CFG
`define LSBF_BEAM_CFG_TX_CONJ 0
`define LSBF_BEAM_CFG_AUTO 1
`define LSBF_BEAM_CFG_TRAIN_SLOT 5:4
`define LSBF_BEAM_CFG_MAST_IDX 15:8
`define LSBF_BEAM_CFG_TRAIN_SLOT_LSB 4
`define LSBF_BEAM_CFG_MAST_IDX_LSB 8
`define LSBF_MAST_IDX_W 8
`define LSBF_BEAM_CFG_W 16
`define LSBF_BEAM_CFG_MASK 16'hFF33

`define LSBF_TRAIN_SLOT_W 2

// Per-element fields
`define LSBF_DC_I 15:0
`define LSBF_DC_Q 31:16
`define LSBF_GAIN_FIELD 17:0
`define LSBF_GAIN_RESET 18'h1_0000
`define LSBF_SKEW_FIELD 3:0
`define LSBF_CNT_FIELD 15:0
`define LSBF_SHIFT_FIELD 4:0

// Coefficient word
`define LSBF_COEF_FIELD 17:0
`define LSBF_COEF_STRB_W 3

// Interrupt enables after reset
`define LSBF_INT_STAT_EN_RESET 21'h1F_FFFF

// Unit windows
`define LSBF_WIN_MAST_BITS 15:12
`define LSBF_WIN_MAST 4'h1
`define LSBF_WIN_TRAIN_BITS 15:12
`define LSBF_WIN_TRAIN 4'h2
`define LSBF_WIN_HW_BITS 15:11
`define LSBF_WIN_HW 5'b0_0110
`define LSBF_WIN_SNAP_BITS 15:15
`define LSBF_WIN_SNAP 1'b1

// Window ports of the register block, index of each unit window
`define LSBF_N_WIN 6
`define LSBF_WIN_ADP 0
`define LSBF_WIN_NAV 1
`define LSBF_WIN_HO 2
`define LSBF_WIN_MST 3
`define LSBF_WIN_TRN 4
`define LSBF_WIN_SNP 5

// Training slots: slot s sample k at 0x2000 + 0x400 s + 4 k
`define LSBF_ADDR_TRAIN_SLOT 11:10
`define LSBF_ADDR_TRAIN_SAMPLE 9:2

// Channel vectors at 0x3000, weights at 0x3400: beam b element e at 0x100 b + 8 e, I then Q
`define LSBF_ADDR_HW_WEIGHT 10
`define LSBF_ADDR_HW_BEAM 9:8
`define LSBF_ADDR_HW_ELEM 7:3
`define LSBF_ADDR_HW_Q 2

// Snapshots: beam b snapshot n element e at 0x8000 + 0x2000 b + 0x80 n + 4 e
`define LSBF_ADDR_SNAP_BEAM 14:13
`define LSBF_ADDR_SNAP_ROW 12:7
`define LSBF_ADDR_SNAP_ELEM 6:2

// Mast table: entry m word w at 0x1000 + 16 m + 4 w
`define LSBF_ADDR_MAST_ENTRY 11:4
`define LSBF_ADDR_MAST_WORD 3:2

// Global registers of the adaptive loop
`define LSBF_REG_TRAIN_SPACING 8'h98
`define LSBF_REG_LOAD 8'h9C
`define LSBF_REG_Q_THRESH 8'hA0
`define LSBF_REG_PEAK_THRESH 8'hA4
`define LSBF_REG_TX_LEVEL 8'hA8
`define LSBF_REG_FS_REF 8'hAC
`define LSBF_GLB_ADAPT_FIRST 8'h98
`define LSBF_GLB_ADAPT_LAST 8'hBC

// Global registers of navigation, handover and tracking
`define LSBF_GLB_NAV_FIRST 8'hC0
`define LSBF_GLB_NAV_LAST 8'hDC
`define LSBF_GLB_HO_FIRST 8'hE0
`define LSBF_GLB_HO_LAST 8'hFC

// Per-beam registers of the adaptive loop
`define LSBF_BREG_TRAIN_OFFSET 6'h1C
`define LSBF_BREG_TRAIN_CFG 6'h20
`define LSBF_BREG_DIR 6'h24
`define LSBF_BREG_CARRIER 6'h28
`define LSBF_BREG_TRAIN_CTRL 6'h2C
`define LSBF_BREG_TRAIN_STAT 6'h30
`define LSBF_BREG_RESID_FREQ 6'h34
`define LSBF_BREG_PHI_MEAS 6'h38
`define LSBF_BREG_THETA_REF 6'h3C
`define LSBF_BREG_ADAPT_FIRST 6'h1C

// Per-element registers of the adaptive loop
`define LSBF_EREG_POS 6'h24
`define LSBF_EREG_ADAPT_FIRST 6'h24

// TRAIN_CFG
`define LSBF_TRAIN_CFG_LEN 8:0
`define LSBF_TRAIN_CFG_LAG 15:12
`define LSBF_TRAIN_CFG_STRIDE 23:16
`define LSBF_TRAIN_CFG_EN 24
`define LSBF_TRAIN_CFG_STEER 25
`define LSBF_TRAIN_CFG_MASK 32'h03FF_F1FF
`define LSBF_TRAIN_CFG_RESET 32'h0004_0100

// TRAIN_CTRL
`define LSBF_TRAIN_CTRL_RESTEER 0

// TRAIN_STAT
`define LSBF_TRAIN_STAT_LAG 3:0
`define LSBF_TRAIN_STAT_PEAK 7:4
`define LSBF_TRAIN_STAT_DETECT 8
`define LSBF_TRAIN_STAT_WEAK 9
`define LSBF_TRAIN_STAT_FALLBACK 10
`define LSBF_TRAIN_STAT_BUSY 11
`define LSBF_TRAIN_STAT_H_EXP 23:16
`define LSBF_TRAIN_STAT_W_EXP 31:24

// DIR, CARRIER and POS
`define LSBF_DIR_U 15:0
`define LSBF_DIR_V 31:16
`define LSBF_CARRIER_FIELD 15:0
`define LSBF_CARRIER_RESET 16'h4000
`define LSBF_POS_X 15:0
`define LSBF_POS_Y 31:16

// Adaptive globals after reset
`define LSBF_TRAIN_SPACING_RESET 32'd8000
`define LSBF_LOAD_RESET 16'h0010
`define LSBF_Q_THRESH_RESET 16'h1000
`define LSBF_PEAK_THRESH_RESET 8'h40
`define LSBF_TX_LEVEL_RESET 16'h4000
`define LSBF_FS_REF_RESET 24'h03_A83B

// SHIFT0 and SHIFT1 transmit gain fields
`define LSBF_SHIFT_TX_SHIFT 12:8
`define LSBF_SHIFT_TX_MANT 23:16

// Bus responses
`define LSBF_RESP_OKAY 2'b00
`define LSBF_RESP_SLVERR 2'b10

// Byte-masked update of a register word
`define LSBF_MERGE(old, data, mask) (((old) & ~(mask)) | ((data) & (mask)))

`endif
