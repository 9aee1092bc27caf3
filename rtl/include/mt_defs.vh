// Shared widths, field positions, token positions and register map
`ifndef MT_DEFS_VH
`define MT_DEFS_VH

// Crossing and link geometry
`define MT_SLOT_CYCLES 13
`define MT_PHASE_W 4
`define MT_IN_LINKS 12
`define MT_LINK_W 32
`define MT_CELLS 48
`define MT_CELLS_PER_LINK 4
`define MT_CODE_W 7
`define MT_EXP_W 4
`define MT_MANT_W 3
`define MT_HDR_W 4
`define MT_TAG_W 3
`define MT_OFFSETS 32
`define MT_OFFSET_W 5
`define MT_RUN_W 3
`define MT_LOSS_W 3
`define MT_CROSSINGS 3564
`define MT_CNUM_W 12
`define MT_ORBIT_W 8
`define MT_FCMD_W 8

// Number formats
`define MT_GAIN_W 11
`define MT_GAIN_FRAC 10
`define MT_ENERGY_W 19
`define MT_SUM_W 25
`define MT_RECIP_W 13
`define MT_RECIP_FRAC 12
`define MT_CUT_W 12
`define MT_FRAC_W 8
`define MT_ACT_W 8
`define MT_LATENT_MAX_W 9
`define MT_LW_W 4
`define MT_LW_MIN 3
`define MT_LW_MAX 9
`define MT_SHIFT_W 4
`define MT_SCALE_W 4
`define MT_WEIGHT_W 2
`define MT_ECODE_W 7
`define MT_SCODE_W 8
`define MT_THRESH_W 12

// Encoder geometry
`define MT_PLANES 3
`define MT_PLANE_DIM 4
`define MT_FILTERS 8
`define MT_KERNEL 3
`define MT_OUT_POS 4
`define MT_ACTS 32
`define MT_LATENTS 16
`define MT_CONV_WEIGHTS 216
`define MT_DENSE_WEIGHTS 512

// Topology B: 4-bit signed weights, two to a byte of the same weight bits,
// split into radix-4 Booth digits w = 4 d1 + d0
`define MT_NIBBLE_W 4
`define MT_FILTERS_B 4
`define MT_ACTS_B 16
`define MT_CONV_WEIGHTS_B 108
`define MT_DENSE_WEIGHTS_B 256
`define MT_DIGIT_W 3
// Digit code bits: value = (one + 2 two), negated when negate is set
`define MT_DIGIT_ONE 0
`define MT_DIGIT_TWO 1
`define MT_DIGIT_NEGATE 2
// Tree widths that are exact for any 8-bit inputs in either topology
`define MT_CONV_TREE_W 17
`define MT_DENSE_TREE_W 16

// Ternary weight codes
`define MT_W_ZERO 2'b00
`define MT_W_PLUS 2'b01
`define MT_W_MINUS 2'b11
`define MT_W_ZERO_ALT 2'b10

// Token positions: cycles after the strobe cycle (position 0)
`define MT_TP_CAPTURE 0
`define MT_TP_ALIGN 1
`define MT_TP_ALIGN_CFG 2
`define MT_TP_CELLS 4
`define MT_TP_TAG_CFG 4
`define MT_TP_CALIB 4
`define MT_TP_LINK_ERR 5
`define MT_TP_STROBE_ERR 13
`define MT_TP_ENERGY 19
`define MT_TP_SELECT 19
`define MT_TP_FRAC 37
`define MT_TP_CONV 37
`define MT_TP_ACT 49
`define MT_TP_DENSE 49
`define MT_TP_LATENT 58
`define MT_TP_PACK 58
`define MT_TP_BUFFER 58
`define MT_TP_REPEAT 5
`define MT_TP_BC_SELECT 33
`define MT_TP_STC_COMPRESS 30
`define MT_TP_SEL_PAYLOAD 58
`define MT_TP_RECORD 58
`define MT_TP_RECORD_HEADER 59
`define MT_TP_PAYLOAD 60
`define MT_TP_FILL 62
`define MT_TP_CRC 63
`define MT_L 64
// Frame counters count a frame this many cycles after its m_link_strobe (slot phase 3)
`define MT_FRAME_EVENT_DELAY 4

// Fast-command codes (pairwise Hamming distance 4)
`define MT_FCMD_IDLE 8'h00
`define MT_FCMD_CROSSING_RESET 8'h0F
`define MT_FCMD_ORBIT_RESET 8'hF0
`define MT_FCMD_IN_LINK_RESET 8'h33
`define MT_FCMD_OUT_LINK_RESET 8'hCC

// Modes
`define MT_MODE_W 3
`define MT_MODE_ENCODER 3'd0
`define MT_MODE_THRESHOLD 3'd1
`define MT_MODE_BEST_CHOICE 3'd2
`define MT_MODE_STC 3'd3
`define MT_MODE_REPEATER 3'd4
`define MT_MODE_ENCODER_B 3'd5
`define MT_MODE_AUTO 3'd6
`define MT_MODE_AUTO_B 3'd7
`define MT_MODES 8
// Bit m set: mode m is built and passes the commit check
`ifndef MT_MODES_PROVIDED
`define MT_MODES_PROVIDED 8'b1111_1111
`endif
// Mode field of a frame that carries its own crossing's whole record
`define MT_FRAME_MODE_RECORD 3'd6

// Packing table: field kinds and widths
`define MT_FIELDS 9
`define MT_FIELD_HEADER 0
`define MT_FIELD_TAG 1
`define MT_FIELD_MODE 2
`define MT_FIELD_FLAGS 3
`define MT_FIELD_SUM 4
`define MT_FIELD_POINTER 5
`define MT_FIELD_PAYLOAD 6
`define MT_FIELD_CRC 7
`define MT_FIELD_REPORT 8
`define MT_START_W 9
`define MT_HEADER_W 8
`define MT_FLAGS_W 4
`define MT_POINTER_W 9
`define MT_POINTER_NONE 9'h1FF
`define MT_REPORT_W 4

// Upset report: region bits, the cycles from a mismatch to the accumulator, and the cycles after
// the voted reset release in which the reset synchronizer's chains may disagree unreported
`define MT_REPORT_CONFIG 0
`define MT_REPORT_TIME 1
`define MT_REPORT_ALIGN 2
`define MT_REPORT_CONTROL 3
`define MT_REPORT_DELAY 3
`define MT_RESET_SETTLE 2

// Frame CRC: CRC-16, x^16 + x^12 + x^5 + 1, no reflection, no final XOR, starts on a half word
`define MT_CRC_W 16
`define MT_CRC_POLY 16'h1021
`define MT_CRC_INIT 16'hFFFF
`define MT_CRC_ALIGN 16

// Error flag bits
`define MT_FLAG_LINK 0
`define MT_FLAG_ZERO_SUM 1
`define MT_FLAG_TRUNC 2
`define MT_FLAG_STROBE 3

// Selection payloads
`define MT_ADDR_W 6
`define MT_BC_N_W 5
`define MT_BC_N_MIN 1
`define MT_BC_N_MAX 16
`define MT_BC_PAIR_W 13
`define MT_STCS 12
`define MT_STC_SUM_W 21
`define MT_STC_POS_W 2
`define MT_STC_FIELD_W 10
`define MT_STC_PAYLOAD_W 120
`define MT_RAW_PAYLOAD_W 336
`define MT_BC_PAYLOAD_W 208
`define MT_STC_EXP_W 5
`define MT_CAP_W 9

// Threshold-sum record
`define MT_REC_COUNT_W 6
`define MT_REC_HDR_W 21
`define MT_REC_EMPTY_W 69
`define MT_AUTO_MAX_W 6

// Payload widths of the buffer's output for a build of ml links: the record stream fills the
// frame less the record pointer, and a whole record of the automatic modes the frame less the mode
// and flags fields, both within the 9-bit capacity and a whole record within its longest
`define MT_MIN_W(a, b) ((a) < (b) ? (a) : (b))
`define MT_MAX_W(a, b) ((a) > (b) ? (a) : (b))
`define MT_STREAM_PAYLOAD_W(ml) `MT_MIN_W((ml) * `MT_LINK_W - `MT_POINTER_W, (1 << `MT_CAP_W) - 1)
`define MT_WHOLE_PAYLOAD_W(ml) `MT_MIN_W(`MT_MIN_W((ml) * `MT_LINK_W - `MT_MODE_W - `MT_FLAGS_W, (1 << `MT_CAP_W) - 1), `MT_REC_EMPTY_W + `MT_CELLS * `MT_ECODE_W)
`define MT_BUF_PAYLOAD_W(ml) `MT_MAX_W(`MT_STREAM_PAYLOAD_W(ml), `MT_WHOLE_PAYLOAD_W(ml))

// I2C
`define MT_I2C_BASE 4'b1100
`define MT_I2C_MIN_PHASE 16
`define MT_I2C_LOW_W 3
`define MT_I2C_DEVICE_W 7

// Register access
`define MT_REGISTER_W 8
`define MT_REGISTER_ADDR_W 16
`define MT_WRITE_PHASE_FIRST 3
`define MT_WRITE_PHASE_LAST 9

// Register map: status and control
`define MT_REG_ID 16'h0000
`define MT_REG_REVISION 16'h0001
`define MT_REG_MAX_LINKS 16'h0002
`define MT_REG_BUF_DEPTH 16'h0003
`define MT_REG_ACC_W 16'h0004
`define MT_REG_COMMIT_CTRL 16'h0010
`define MT_REG_COMMIT_TARGET_LO 16'h0011
`define MT_REG_COMMIT_TARGET_HI 16'h0012
`define MT_REG_COMMIT_STATUS 16'h0013
`define MT_REG_CHECK_STATUS 16'h0014
`define MT_REG_COUNTER_CLEAR 16'h0018
`define MT_REG_STROBE_ERR_COUNT 16'h0019
`define MT_REG_FCMD_INVALID_COUNT 16'h001A
`define MT_REG_OFF_WRAP_COUNT 16'h001B
`define MT_REG_TAG_MISMATCH_COUNT 16'h001C
`define MT_REG_UPSET_CONFIG_COUNT 16'h001D
`define MT_REG_UPSET_CONTROL_COUNT 16'h001E
`define MT_REG_LINK_LOCKED_LO 16'h0020
`define MT_REG_LINK_LOCKED_HI 16'h0021
`define MT_REG_ORBIT_COUNT 16'h0022
`define MT_REG_TIME_STATUS 16'h0023
`define MT_REG_FRAME_COUNTER_CLEAR 16'h0027
`define MT_REG_LINK_ERR_FRAMES_LO 16'h0028
`define MT_REG_LINK_ERR_FRAMES_HI 16'h0029
`define MT_REG_ZERO_SUM_FRAMES_LO 16'h002A
`define MT_REG_ZERO_SUM_FRAMES_HI 16'h002B
`define MT_REG_TRUNC_FRAMES_LO 16'h002C
`define MT_REG_TRUNC_FRAMES_HI 16'h002D
`define MT_REG_STROBE_ERR_FRAMES_LO 16'h002E
`define MT_REG_STROBE_ERR_FRAMES_HI 16'h002F
`define MT_REG_CRC_MISMATCH_LO 16'h0030
`define MT_REG_CRC_MISMATCH_HI 16'h0031
`define MT_REG_GEN_ERROR_COUNT 16'h001F
`define MT_REG_PATTERN_STATUS 16'h0024
`define MT_REG_SNAPSHOT_CTRL 16'h0040
`define MT_REG_SNAPSHOT_STATUS 16'h0041
`define MT_REG_SNAPSHOT_TRIGGER_ENTRY 16'h0042
`define MT_REG_SNAPSHOT_VALID 16'h0043
`define MT_REG_SNAPSHOT_NEXT 16'h0044
`define MT_REG_SNAPSHOT_TRIG_CROSSING_LO 16'h0045
`define MT_REG_SNAPSHOT_TRIG_CROSSING_HI 16'h0046
`define MT_REG_SNAPSHOT_SOURCE 16'h0048
`define MT_REG_SNAPSHOT_TRIGGER 16'h0049
`define MT_REG_SNAPSHOT_POST 16'h004A
`define MT_REG_SNAPSHOT_CROSSING_LO 16'h004B
`define MT_REG_SNAPSHOT_CROSSING_HI 16'h004C

// Register map: windows
`define MT_PATTERN_WINDOW_BASE 16'h0800
`define MT_PATTERN_WINDOW_END 16'h0BFF
`define MT_SNAPSHOT_WINDOW_BASE 16'h1000
`define MT_SNAPSHOT_WINDOW_END 16'h17FF

// Register map: configuration
`define MT_REG_MODE 16'h0100
`define MT_REG_LATENT_WIDTH 16'h0101
`define MT_REG_BC_N 16'h0102
`define MT_REG_OUT_LINKS 16'h0103
`define MT_REG_LINK_ENABLE_LO 16'h0104
`define MT_REG_LINK_ENABLE_HI 16'h0105
`define MT_REG_LOCK_N 16'h0106
`define MT_REG_LOSS_N 16'h0107
`define MT_REG_TAG_OFFSET 16'h0108
`define MT_REG_TRAIN_COUNT 16'h0109
`define MT_REG_HEADER 16'h010A
`define MT_REG_IDLE_WORD 16'h010C
`define MT_REG_TRAIN_WORD 16'h0110
`define MT_REG_FIELD_BASE 16'h0120
`define MT_REG_PAYLOAD_CAP 16'h012E
`define MT_REG_AUTO_MAX_CELLS 16'h0130
`define MT_REG_CRC_FIELD 16'h0132
`define MT_REG_REPORT_FIELD 16'h0134
`define MT_REG_PATTERN_SOURCE_LO 16'h0138
`define MT_REG_PATTERN_SOURCE_HI 16'h0139
`define MT_REG_PATTERN_LENGTH 16'h013A
`define MT_REG_PATTERN_SLIP 16'h013B
`define MT_REG_PATTERN_HEADER 16'h013C
`define MT_REG_GAIN_BASE 16'h0200
`define MT_REG_THRESH_BASE 16'h0300
`define MT_REG_CONV_WEIGHT_BASE 16'h0400
`define MT_REG_CONV_SHIFT_BASE 16'h0440
`define MT_REG_DENSE_WEIGHT_BASE 16'h0500
`define MT_REG_DENSE_SCALE_BASE 16'h0580
`define MT_REG_DENSE_SHIFT_BASE 16'h0590

// Fixed register values
`define MT_ID_VALUE 8'h4D
`define MT_REVISION_VALUE 8'h05

// Commit control and status bits
`define MT_COMMIT_ARM 0
`define MT_COMMIT_CANCEL 1
`define MT_STATUS_ARMED 0
`define MT_STATUS_DONE 1
`define MT_STATUS_CANCELLED 2
`define MT_STATUS_REJECTED_TARGET 3
`define MT_STATUS_REJECTED_CHECK 4
`define MT_STATUS_WINDOW 5
`define MT_COMMIT_STATUS_W 6

// Check status bits
`define MT_CHECK_MODE 0
`define MT_CHECK_SETTING 1
`define MT_CHECK_OVERLAP 2
`define MT_CHECK_OUTSIDE 3
`define MT_CHECK_PAYLOAD 4
`define MT_CHECK_CRC_START 5
`define MT_CHECK_STATUS_W 6

// Counter clear bits
`define MT_CLEAR_STROBE_ERR 0
`define MT_CLEAR_FCMD_INVALID 1
`define MT_CLEAR_OFF_WRAP 2
`define MT_CLEAR_TAG_MISMATCH 3
`define MT_CLEAR_UPSET_CONFIG 4
`define MT_CLEAR_UPSET_CONTROL 5
`define MT_CLEAR_GEN_ERROR 6
`define MT_CLEAR_PATTERN_REFUSED 7

// Frame counters, in FRAME_COUNTER_CLEAR bit order (the first four in error flag order)
`define MT_FRAME_COUNTERS 5
`define MT_FRAME_COUNTER_W 16
`define MT_FRAME_CLEAR_LINK_ERR 0
`define MT_FRAME_CLEAR_ZERO_SUM 1
`define MT_FRAME_CLEAR_TRUNC 2
`define MT_FRAME_CLEAR_STROBE_ERR 3
`define MT_FRAME_CLEAR_CRC_MISMATCH 4

// Event counters and upset sources
`define MT_COUNTERS 6
`define MT_COUNTER_W 8
`define MT_CONTROL_UPSETS 4

// Configuration field widths and limits
`define MT_SHADOW_BLOCKS 5
`define MT_CONFIG_GROUPS 8
`define MT_OUT_LINKS_W 4
`define MT_OUT_LINKS_MIN 1
`define MT_TAG_OFFSET_W 4
`define MT_TRAIN_COUNT_W 8
`define MT_LOCK_N_MIN 1
`define MT_LOSS_N_MIN 2

// Reset values
`define MT_RST_MODE 3'd0
`define MT_RST_LATENT_WIDTH 4'd5
`define MT_RST_BC_N 5'd16
`define MT_RST_OUT_LINKS 4'd4
`define MT_RST_LINK_ENABLE 12'hFFF
`define MT_RST_LOCK_N 3'd3
`define MT_RST_LOSS_N 3'd4
`define MT_RST_TAG_OFFSET 4'd0
`define MT_RST_TRAIN_COUNT 8'd4
`define MT_RST_HEADER 8'hA5
`define MT_RST_IDLE_WORD 32'h0000_0000
`define MT_RST_TRAIN_WORD 32'hAAAA_AAAA
`define MT_RST_GAIN 11'd1024
`define MT_RST_THRESH 12'hFFF
`define MT_RST_CONV_SHIFT 4'd0
`define MT_RST_DENSE_SCALE 4'd1
`define MT_RST_DENSE_SHIFT 4'd0
`define MT_RST_PAYLOAD_CAP 9'd80
`define MT_RST_AUTO_MAX_CELLS 6'd0
`define MT_RST_START_HEADER 9'd0
`define MT_RST_START_TAG 9'd8
`define MT_RST_START_MODE 9'd20
`define MT_RST_START_FLAGS 9'd23
`define MT_RST_START_SUM 9'd27
`define MT_RST_START_POINTER 9'd0
`define MT_RST_START_PAYLOAD 9'd35
`define MT_RST_START_CRC 9'd0
`define MT_RST_START_REPORT 9'd0
`define MT_RST_PATTERN_SOURCE 12'h000
`define MT_RST_PATTERN_LENGTH 3'd4
`define MT_RST_PATTERN_SLIP 5'd0
`define MT_RST_PATTERN_HEADER 1'b1
`define MT_RST_FIELD_ENABLE 9'b0_0101_1111

// Pattern generator: 16 entries of 12 words, eight rows of the one-port RAM each (six rows of two
// words, one row of parity bits, one spare); the length is a code c for 2^c entries
`define MT_PATTERN_DEPTH 16
`define MT_PATTERN_ENTRY_W 4
`define MT_PATTERN_LENGTH_W 3
`define MT_PATTERN_LENGTH_MAX 3'd4
`define MT_PATTERN_SLIP_W 5
`define MT_PATTERN_ROW_W 64
`define MT_PATTERN_ROWS 128
`define MT_PATTERN_ROW_ADDR_W 7
`define MT_PATTERN_DATA_ROWS 6
`define MT_PATTERN_PARITY_ROW 6
`define MT_PATTERN_ENTRY_ROWS 8
`define MT_PATTERN_BYTES_PER_ENTRY 64
`define MT_PATTERN_READ_AHEAD 2
// Cycle of a token in which GEN_ERROR_COUNT counts its crossing
`define MT_TP_GEN_COUNT 4
`define MT_PATTERN_STATUS_OWNED 0
`define MT_PATTERN_STATUS_REFUSED 1

// Snapshot buffer: 16 entries of eight rows in a one-port RAM
`define MT_SNAPSHOT_DEPTH 16
`define MT_SNAPSHOT_ENTRY_W 4
`define MT_SNAPSHOT_ROWS 128
`define MT_SNAPSHOT_ROW_ADDR_W 7
`define MT_SNAPSHOT_ENTRY_ROWS 8
`define MT_SNAPSHOT_BYTES_PER_ENTRY 128
`define MT_SNAPSHOT_POST_W 4
`define MT_SNAPSHOT_VALID_W 5
`define MT_SNAPSHOT_SOURCE_INPUT 1'b0
`define MT_SNAPSHOT_SOURCE_OUTPUT 1'b1
// Input entries: rows 0 to 5 in cycles 1 to 6 of the token, row 7 in cycle 7; output entries:
// rows 0 to 7 from S + 4, S being the cycle of m_link_strobe (position 64)
`define MT_TP_SNAP_INPUT_FIRST 1
`define MT_TP_SNAP_INPUT_END 7
`define MT_SNAP_OUTPUT_FIRST 4
`define MT_SNAP_OUTPUT_END 11
`define MT_SNAPSHOT_META_ROW 7
// SNAPSHOT_CTRL bits
`define MT_SNAPSHOT_ARM 0
`define MT_SNAPSHOT_TRIGGER 1
`define MT_SNAPSHOT_STOP 2
// SNAPSHOT_TRIGGER bits
`define MT_SNAPSHOT_TRIGGER_W 7
`define MT_TRIGGER_CROSSING 0
`define MT_TRIGGER_LINK 1
`define MT_TRIGGER_FLAG_FIRST 2
`define MT_TRIGGER_SELF_CHECK 6
// SNAPSHOT_STATUS bits
`define MT_SNAPSHOT_STATUS_ARMED 0
`define MT_SNAPSHOT_STATUS_TRIGGERED 1
`define MT_SNAPSHOT_STATUS_DONE 2
`define MT_SNAPSHOT_STATUS_READ_REFUSED 3
`define MT_SNAPSHOT_STATUS_ARM_REFUSED 4

`endif
