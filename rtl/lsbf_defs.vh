// Landshut-BF shared widths and fields

`ifndef LSBF_DEFS_VH
`define LSBF_DEFS_VH

// Sample and coefficient formats
`define LSBF_SAMPLE_W 16
`define LSBF_CPLX_W 32
`define LSBF_COEF_W 18
`define LSBF_COEF_CPLX_W 36
`define LSBF_DC_W 16
`define LSBF_GAIN_W 18
`define LSBF_GAIN_FRAC 16
`define LSBF_SKEW_W 4
`define LSBF_SKEW_MAX 8
`define LSBF_SHIFT_W 5
`define LSBF_ACC_W 44
`define LSBF_ROT_IN_W 18
`define LSBF_ROT_IN_CPLX_W 36
`define LSBF_SINCOS_W 18
`define LSBF_SINCOS_AMP 131071
`define LSBF_TID_W 16
`define LSBF_ROT_SHIFT 19
`define LSBF_CNT_W 16

// Time base
`define LSBF_TS_W 64
`define LSBF_FRAME_LEN_W 32

// NCO
`define LSBF_PHASE_W 32
`define LSBF_FREQ_W 32
`define LSBF_FREQ_FRAC_W 24
`define LSBF_FREQ_EXT_W 56
`define LSBF_RATE_W 32
`define LSBF_CORDIC_ANGLE_W 24
`define LSBF_CORDIC_ITER 20
`define LSBF_CORDIC_XY_W 25
`define LSBF_CORDIC_GUARD 6
`define LSBF_CORDIC_X0 5093968

// Receive pipeline, cycles per unit (fixed for every build)
`define LSBF_LAT_INGEST 6
`define LSBF_LAT_SKEW 1
`define LSBF_LAT_COMB 14
`define LSBF_LAT_ROT 5
`define LSBF_LAT_OUT 2
`define LSBF_LAT_RX 28

// Stage positions: the cycle, relative to a sample's tag, in which a stage
// uses the beam state for that sample
`define LSBF_POS_COMB_IN 7
`define LSBF_POS_COEF 7
`define LSBF_POS_SHIFT 19
`define LSBF_POS_ROT 21
`define LSBF_POS_MAP 26

// Timed commands
`define LSBF_APPLY_LEAD 16
`define LSBF_D_MIN 20
`define LSBF_D_LOAD 17

// Lead of each copy of now over the timestamp, in cycles (0 to 12)
`define LSBF_LEAD_SEQ 2
`define LSBF_LEAD_HO 2
`define LSBF_LEAD_TRK 0
`define LSBF_LEAD_REG 1
`define LSBF_LEAD_MAN 0
`define LSBF_LEAD_GEO 0
`define LSBF_LEAD_ING 0
`define LSBF_GUARD_LEN 64
`define LSBF_QUEUE_DEPTH 16
`define LSBF_QUEUE_CNT_W 5
`define LSBF_RST_LEN 16

// Command kinds
`define LSBF_KIND_W 2
`define LSBF_KIND_SWAP 2'd0
`define LSBF_KIND_NCO 2'd1
`define LSBF_KIND_MAP 2'd2
`define LSBF_KIND_RSVD 2'd3

// Command sources
`define LSBF_SRC_SW 2'd0
`define LSBF_SRC_HO 2'd1
`define LSBF_SRC_TRK 2'd2

// Refusal reasons
`define LSBF_REASON_W 3
`define LSBF_REASON_NONE 3'd0
`define LSBF_REASON_LATE 3'd1
`define LSBF_REASON_FULL 3'd2
`define LSBF_REASON_SWAP 3'd3
`define LSBF_REASON_INVALID 3'd4
`define LSBF_REASON_STALE 3'd5

// Beam map word: rx map, rx enables, tx map, tx enables
`define LSBF_MAP_W 28
`define LSBF_MAP_RX_MAP 7:0
`define LSBF_MAP_RX_EN 11:8
`define LSBF_MAP_TX_MAP 23:16
`define LSBF_MAP_TX_EN 27:24
`define LSBF_MAP_RESET 28'h0F_E40F_E4

// Shadow bank states
`define LSBF_SHADOW_W 2
`define LSBF_SHADOW_FREE 2'd0
`define LSBF_SHADOW_READY 2'd1
`define LSBF_SHADOW_QUEUED 2'd2
`define LSBF_SHADOW_GUARD 2'd3

// Interrupt status bits
`define LSBF_IRQ_W 21
`define LSBF_IRQ_LATE 0
`define LSBF_IRQ_QFULL 1
`define LSBF_IRQ_CANCEL 2
`define LSBF_IRQ_SWAP_REFUSED 3
`define LSBF_IRQ_CMD_INVALID 4
`define LSBF_IRQ_TS_LOADED 5
`define LSBF_IRQ_RX_SAT 6
`define LSBF_IRQ_TX_UNDERFLOW 7
`define LSBF_IRQ_TRAIN_SKIP 8
`define LSBF_IRQ_SLOT_CONFLICT 9
`define LSBF_IRQ_WEAK_TRAIN 10
`define LSBF_IRQ_FALLBACK 11
`define LSBF_IRQ_NAV_STALE 12
`define LSBF_IRQ_NAV_ALARM 13
`define LSBF_IRQ_HO_DEFER 14
`define LSBF_IRQ_NAV_REJECT 15
`define LSBF_IRQ_HO_DONE 16
`define LSBF_IRQ_WEIGHTS_READY 17
`define LSBF_IRQ_DEFER_ALARM 18
`define LSBF_IRQ_VEL_ALARM 19
`define LSBF_IRQ_SWAP_DONE 20

// Training correlator
`define LSBF_N_LAG 16
`define LSBF_LAG_W 4
`define LSBF_N_SLOT 4
`define LSBF_SLOT_LEN 256
`define LSBF_SLOT_ADDR_W 8
`define LSBF_TRAIN_LEN_W 9
`define LSBF_STRIDE_W 8
`define LSBF_STRIDE_MIN 4
`define LSBF_N_SNAP 64
`define LSBF_SNAP_IDX_W 6
`define LSBF_LTAP_W 18
`define LSBF_LTAP_FRAC 16
`define LSBF_EREF_W 48
`define LSBF_SNAPE_W 48
`define LSBF_PHI_W 16
`define LSBF_SPACING_W 32

// Block floating point of the channel vector and the weights
`define LSBF_MANT_W 24
`define LSBF_MANT_CPLX_W 48
`define LSBF_EXP_W 8

// Solver and generator settings
`define LSBF_LOAD_W 16
`define LSBF_LOAD_FRAC 12
`define LSBF_QTH_W 16
`define LSBF_QTH_FRAC 16
`define LSBF_PEAK_TH_W 8
`define LSBF_PEAK_TH_FRAC 4
`define LSBF_DIR_W 16
`define LSBF_DIR_FRAC 14
`define LSBF_CARRIER_W 16
`define LSBF_CARRIER_FRAC 14
`define LSBF_POS_W 16
`define LSBF_POS_FRAC 12
`define LSBF_FS_REF_W 24
`define LSBF_FS_REF_FRAC 24
`define LSBF_TX_LEVEL_W 16
`define LSBF_TXG_MANT_W 8
`define LSBF_TXG_SHIFT_W 5
`define LSBF_TXG_W 13

// Fields of the generator's bank write port
`define LSBF_FIELD_W 2
`define LSBF_FIELD_COEF 2'd0
`define LSBF_FIELD_SHIFT 2'd1
`define LSBF_FIELD_TXG 2'd2

// Navigation and mast table
`define LSBF_MAST_W 128
`define LSBF_MAST_IDX_MAX_W 8
`define LSBF_RANGE_W 32
`define LSBF_GEO_PERIOD 400

// Register windows served by units, request held until acknowledged
`define LSBF_WIN_ACK_MIN 1

// Navigation record
`define LSBF_NAV_W 160

// Register bus
`define LSBF_ADDR_W 16
`define LSBF_DATA_W 32

// Identification
`define LSBF_ID_VALUE 32'h4C53_4246
`define LSBF_VERSION_VALUE 32'h0001_0000

// Transmit path: latency, stage positions relative to the presentation
// cycle, and formats
`define LSBF_LAT_TX 25
`define LSBF_POS_TX_UNDERFLOW 0
`define LSBF_POS_TX_MAP 1
`define LSBF_POS_TX_ROT 6
`define LSBF_POS_TX_COEF 10
`define LSBF_POS_TX_GAIN 15
`define LSBF_TX_ROT_LAG 15
`define LSBF_TX_U_W 18
`define LSBF_TX_U_CPLX_W 36
`define LSBF_TX_ROT_SHIFT 17
`define LSBF_TX_P_W 40
`define LSBF_TX_Z_W 18
`define LSBF_TX_CAL_FRAC 16
`define LSBF_TXG_MANT_RESET 8'h80
`define LSBF_TXG_SHIFT_RESET 5'd7

// Handover scheduler and Doppler tracker
`define LSBF_HO_CNT_W 8
`define LSBF_HO_STEP_W 8
`define LSBF_HO_MARGIN_W 20
`define LSBF_HO_MARGIN_MASK 32'h000F_FFFF
`define LSBF_HO_MARGIN_RESET 32'h0000_0800
`define LSBF_HO_CTRL_INIT 0
`define LSBF_HO_CTRL_TRK_RESTART 1
`define LSBF_HO_CFG_INTERVAL 7:0
`define LSBF_HO_CFG_DEFER_LIMIT 15:8
`define LSBF_HO_CFG_STEP 23:16
`define LSBF_HO_CFG_TRK_EN_LSB 24
`define LSBF_HO_CFG_TRK_EN_ALL 32'h0F00_0000
`define LSBF_HO_CFG_ACQ_SHIFT 30:28
`define LSBF_HO_CFG_MASK 32'h7FFF_FFFF
`define LSBF_HO_CFG_RESET 32'h2F20_0801
`define LSBF_HO_ROLE_W 2
`define LSBF_HO_ROLE_IDLE 2'd0
`define LSBF_HO_ROLE_SPARE 2'd1
`define LSBF_HO_ROLE_AHEAD 2'd2
`define LSBF_HO_ROLE_BEHIND 2'd3
`define LSBF_HO_DECIDE_LEAD 2048
`define LSBF_HO_DECIDE_MIN 64
`define LSBF_HO_SWAP_LEAD 32
`define LSBF_HO_WIN_LEAD 32
`define LSBF_HO_RANGE_W 16
`define LSBF_HO_RANGE_SHIFT 4
`define LSBF_HO_DT_W 12
`define LSBF_HO_ADV_MUL 687
`define LSBF_HO_VEL_SHIFT 12
`define LSBF_HO_VEL_W 16
`define LSBF_HO_ADV_SHIFT 32
`define LSBF_TRK_GAIN_W 16
`define LSBF_TRK_ACQ_SHIFT_W 3
`define LSBF_TRK_GAIN_RESET 32'h053E_14F9
`define LSBF_TRK_CFG_RESET 32'h1000_0000
`define LSBF_TRK_ACQ_RESET 32'h10C7_0432
`define LSBF_TRK_GRID_W 18
`define LSBF_TRK_OFFSET_MIN 256
`define LSBF_TRK_DT_W 20
`define LSBF_TRK_MODE_W 2
`define LSBF_TRK_MODE_OFF 2'd0
`define LSBF_TRK_MODE_ACQ 2'd1
`define LSBF_TRK_MODE_TRACK 2'd2

// Geometry predictor: internal widths, nav window registers and fields
`define LSBF_GEO_OP_W 34
`define LSBF_GEO_POS_W 48
`define LSBF_GEO_INV_W 25
`define LSBF_GEO_RECIP_W 24
`define LSBF_GEO_MANT_W 29
`define LSBF_GEO_XY_W 32
`define LSBF_GEO_ITER 24
`define LSBF_GEO_BEAM_W 2
`define LSBF_REG_NAV_CTRL 8'hC0
`define LSBF_REG_COAST_AGE 8'hC4
`define LSBF_REG_MAX_AGE 8'hC8
`define LSBF_REG_SAMPLE_RATE 8'hCC
`define LSBF_REG_NAV_STATUS 8'hD0
`define LSBF_REG_PRED_POS 8'hD4
`define LSBF_REG_PRED_VEL 8'hD8
`define LSBF_REG_PRED_TS 8'hDC
`define LSBF_NAV_CTRL_START 7:0
`define LSBF_NAV_CTRL_LOAD 8
`define LSBF_NAV_STATUS_MAST 7:0
`define LSBF_NAV_STATUS_STALE 8
`define LSBF_NAV_STATUS_ALARM 9
`define LSBF_NAV_STATUS_HELD 10
`define LSBF_NAV_STATUS_REJECT 31:16
`define LSBF_COAST_AGE_RESET 32'd4000000
`define LSBF_MAX_AGE_RESET 32'd40000000
`define LSBF_SAMPLE_RATE_RESET 32'd400000000
`define LSBF_MAST_WORD_MASK 128'h8FF3_FFFF_00FF_FFFF_00FF_FFFF_FFFF_FFFF

// Training correlator: window start lead, stage widths and snapshot groups
`define LSBF_CORR_START_LEAD 10
`define LSBF_CORR_ACC_W 41
// Cycles the pipelined multiply-accumulate adds over a single-stage one
`define LSBF_CORR_MAC_DELAY 3
`define LSBF_CORR_SREG_LEN 35
`define LSBF_CORR_BEAM_OFFSET 19
`define LSBF_CORR_FEED_LEAD 4
`define LSBF_SNAP_GROUPS 4
`define LSBF_RECIP_W 24

// Weight solver: CORDIC steps and guard bits, engines from the triangle size
`define LSBF_SOLVER_ITER 24
`define LSBF_SOLVER_GUARD 6
`define LSBF_SOLVER_ENGINES(n) ((n) * ((n) + 1) <= 34 ? 1 : (n) * ((n) + 1) <= 68 ? 2 : \
    (n) * ((n) + 1) <= 136 ? 4 : (n) * ((n) + 1) <= 272 ? 8 : (n) * ((n) + 1) <= 544 ? 16 : 32)

`endif
