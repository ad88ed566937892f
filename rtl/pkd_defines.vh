// ============================================================================
// pkd_defines.vh : shared widths, layouts and constants
// ============================================================================
`ifndef PKD_DEFINES_VH
`define PKD_DEFINES_VH

// ----------------------------------------------------------------------------
// Lanes and beats
// ----------------------------------------------------------------------------
// Lane masks and lane indices in tags are sized for 16 lanes in every build.
// A LANES=4 build leaves the upper mask bits zero.
`define PKD_MAX_LANES        16
`define PKD_LANE_W           4
`define PKD_POLS             2

// ----------------------------------------------------------------------------
// Sample and symbol formats
// ----------------------------------------------------------------------------
`define PKD_IN_W             8     // raw input I or Q
`define PKD_IN_CPX_W         16    // raw complex sample {Q, I}
`define PKD_SMP_W            10    // conditioned and interpolated I or Q
`define PKD_SMP_CPX_W        20    // {Q, I}
`define PKD_SYM_W            12    // equalized symbol I or Q
`define PKD_SYM_CPX_W        24    // {Q, I}
`define PKD_SYM_RMS          512   // constellation RMS amplitude
`define PKD_QPSK_AMP         362   // round(512 / sqrt(2))
`define PKD_PHASE_W          16    // full circle is 2^16
`define PKD_LLR_W            5
`define PKD_LLR_SLOTS        8
`define PKD_LLR_MAX          15
`define PKD_TAP_W            16    // equalizer tap I or Q, S1.14
`define PKD_TAP_CPX_W        32
`define PKD_MAX_TAPS         15

// ----------------------------------------------------------------------------
// Formats and modes
// ----------------------------------------------------------------------------
`define PKD_FMT_QPSK         2'd0
`define PKD_FMT_QAM16        2'd1
`define PKD_FMT_QAM64        2'd2
`define PKD_FMT_QAM256       2'd3

`define PKD_CAND_1           2'd0
`define PKD_CAND_4           2'd1
`define PKD_CAND_9           2'd2

// ----------------------------------------------------------------------------
// Frame
// ----------------------------------------------------------------------------
`define PKD_TRAIN_LEN        64
`define PKD_PILOT_LFSR_W     9
`define PKD_PILOT_SEED_X     9'h1A5
`define PKD_PILOT_SEED_Y     9'h0F3
`define PKD_P_MIN            16
`define PKD_P_MAX            256
`define PKD_L_MAX            32768
`define PKD_FLIP_SYMBOLS     8192

// ----------------------------------------------------------------------------
// Sequence numbers
// ----------------------------------------------------------------------------
`define PKD_BSEQ_W           10    // block sequence number, modulo 1024
`define PKD_GEN_W            3     // lock generation, modulo 8

// ----------------------------------------------------------------------------
// Frame tag, one per beat
// ----------------------------------------------------------------------------
`define PKD_TAG_LANE_VALID   15:0
`define PKD_TAG_HEAD_LANE    19:16
`define PKD_TAG_SYNC         20
`define PKD_TAG_SF_START     21
`define PKD_TAG_SF_LANE      25:22
`define PKD_TAG_TRAIN_MASK   41:26
`define PKD_TAG_TRAIN_INDEX  47:42
`define PKD_TAG_GRID         48
`define PKD_TAG_GRID_LANE    52:49
`define PKD_TAG_GRID_SYM_X   54:53
`define PKD_TAG_GRID_SYM_Y   56:55
`define PKD_TAG_BLOCK_OFS    64:57
`define PKD_TAG_BLOCK_SEQ    74:65
`define PKD_TAG_EPOCH        75
`define PKD_TAG_GEN          78:76
`define PKD_TAG_W            79

// ----------------------------------------------------------------------------
// Settings bank, one per epoch
// ----------------------------------------------------------------------------
`define PKD_CFG_FORMAT       1:0
`define PKD_CFG_P            10:2
`define PKD_CFG_M            22:11
`define PKD_CFG_K            25:23
`define PKD_CFG_EM_ITER      27:26
`define PKD_CFG_EM_CAND      29:28
`define PKD_CFG_MA_LEN       34:30
`define PKD_CFG_EQ_TAPS      38:35
`define PKD_CFG_PN_VAR       62:39
`define PKD_CFG_RECIP_P      80:63
`define PKD_CFG_W            81

// ----------------------------------------------------------------------------
// Kalman record, one per block
// ----------------------------------------------------------------------------
`define PKD_REC_BLOCK_SEQ    9:0
`define PKD_REC_GEN          12:10
`define PKD_REC_EPOCH        13
`define PKD_REC_MEAN_X       29:14
`define PKD_REC_DELTA_X      45:30
`define PKD_REC_MEAN_Y       61:46
`define PKD_REC_DELTA_Y      77:62
`define PKD_REC_J0           101:78
`define PKD_REC_J1           125:102
`define PKD_REC_V0           149:126
`define PKD_REC_V1           173:150
`define PKD_REC_V2           203:174
`define PKD_REC_LLR_SCALE    231:204
`define PKD_REC_W            232
`define PKD_REC_V2_W         30
`define PKD_REC_LLR_W        28
`define PKD_COEF_W           154

// ----------------------------------------------------------------------------
// Output tuser
// ----------------------------------------------------------------------------
`define PKD_TUSER_LANE_VALID 15:0
`define PKD_TUSER_PILOT      31:16
`define PKD_TUSER_SF_START   32
`define PKD_TUSER_SF_LANE    36:33
`define PKD_TUSER_FORMAT     38:37
`define PKD_TUSER_DISCARD    39
`define PKD_TUSER_W          40

// ----------------------------------------------------------------------------
// Equalizer adaptation
// ----------------------------------------------------------------------------
`define PKD_EQ_MODE_W        2
`define PKD_EQ_MODE_FROZEN   2'd0
`define PKD_EQ_MODE_CMA      2'd1
`define PKD_EQ_MODE_RDE      2'd2
`define PKD_EQ_MODE_DD       2'd3
`define PKD_EQ_REG_PART_W    6     // regressor I or Q
`define PKD_EQ_REG_W         360   // 2 inputs x 15 taps x {Q, I}
`define PKD_EQ_ERROR_W       16    // error I or Q
`define PKD_EQ_ERROR_BUS_W   64    // X at 0, Y at 32, each {Q, I}
`define PKD_EQ_REG_DELAY     20    // T/2 beat to the store input
`define PKD_EQ_TAP_FRAC_W    8     // guard bits below a tap LSB
`define PKD_EQ_DELTA_W       26    // tap step in units of 2^-8 LSB

// Register fields, as the registers hold them
`define PKD_EQ_CTRL_W        5
`define PKD_EQ_CTRL_MODE     1:0
`define PKD_EQ_CTRL_FREEZE   4
`define PKD_EQ_STEP_W        26
`define PKD_EQ_STEP_CMA      4:0
`define PKD_EQ_STEP_RDE      12:8
`define PKD_EQ_STEP_DD       20:16
`define PKD_EQ_STEP_PILOT    25:24
`define PKD_EQ_BLOCK_W       10
`define PKD_EQ_SING_W        16
`define PKD_EQ_SING_ENABLE   0
`define PKD_EQ_SING_TRAINING 1
`define PKD_EQ_SING_LOG      7:4
`define PKD_EQ_SING_THRESHOLD 15:8
`define PKD_EQ_STATUS_MODE   1:0
`define PKD_EQ_STATUS_LAG    11:8
`define PKD_EQ_STATUS_RULE   12
`define PKD_EQ_STATUS_UPDATES 31:16
`define PKD_EQ_CONV_W        32
`define PKD_EQ_CONV_LOG      3:0
`define PKD_EQ_CONV_THRESHOLD 15:8
`define PKD_EQ_CONV_HOLD     19:16
`define PKD_EQ_CONV_SETTLE   22:20
`define PKD_EQ_CONV_CEILING  31:24

// ----------------------------------------------------------------------------
// Build sizes
// ----------------------------------------------------------------------------
`define PKD_STORE_BEATS      128
`define PKD_APB_ADDR_W       12
`define PKD_APB_DATA_W       32

// ----------------------------------------------------------------------------
// Block identifier and release
// ----------------------------------------------------------------------------
`define PKD_ID_BLOCK         16'h504B
`define PKD_ID_MAJOR         8'h01
`define PKD_ID_MINOR         8'h00

`endif
