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

// Bus responses
`define LSBF_RESP_OKAY 2'b00
`define LSBF_RESP_SLVERR 2'b10

// Byte-masked update of a register word
`define LSBF_MERGE(old, data, mask) (((old) & ~(mask)) | ((data) & (mask)))

`endif
