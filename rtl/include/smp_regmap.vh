// Register addresses and fields, byte addresses of 32-bit registers.

// GLOBAL
localparam [15:0] SMP_REG_ID = 16'h0000;
localparam [15:0] SMP_REG_BUILD = 16'h0004;
localparam [15:0] SMP_REG_BUILD2 = 16'h0008;
localparam [15:0] SMP_REG_TIM_CFG = 16'h0010;
localparam [15:0] SMP_REG_ORBIT_LEN = 16'h0014;
localparam [15:0] SMP_REG_BC_LOAD = 16'h0018;
localparam [15:0] SMP_REG_TRIG_AGE = 16'h001C;
localparam [15:0] SMP_REG_LINK_CFG = 16'h0020;
localparam [15:0] SMP_REG_TIM_STATUS = 16'h0024;
localparam [15:0] SMP_REG_CMD = 16'h0028;
localparam [15:0] SMP_REG_STICKY = 16'h0030;
localparam [15:0] SMP_REG_IRQ_MASK = 16'h0034;
localparam [15:0] SMP_REG_IRQ_STATUS = 16'h0038;
localparam [15:0] SMP_REG_LINK_UP = 16'h0040;  // four words
localparam [15:0] SMP_REG_LINK_FLAGGED = 16'h0050;  // four words
localparam [15:0] SMP_REG_PRBS_TIME_LO = 16'h0060;
localparam [15:0] SMP_REG_PRBS_TIME_HI = 16'h0064;
localparam [15:0] SMP_REG_ISO_PT_MIN = 16'h0068;
localparam [15:0] SMP_REG_XCH_CFG = 16'h006C;
localparam [15:0] SMP_REG_XCH_CNT = 16'h0070;

// ID: signature "SM", then the release number, major and minor. Release 1.2
// reads 32'h534D_0102.
localparam [31:0] SMP_ID_VALUE = 32'h534D_0102;
localparam [15:0] SMP_ID_SIGNATURE = 16'h534D;
localparam [7:0] SMP_RELEASE_MAJOR = 8'd1;
localparam [7:0] SMP_RELEASE_MINOR = 8'd2;
localparam integer SMP_ID_SIGNATURE_LSB = 16;
localparam integer SMP_ID_MAJOR_LSB = 8;
localparam integer SMP_ID_MINOR_LSB = 0;

// PER LINK, at SMP_LINK_BASE + l * SMP_LINK_STRIDE
localparam [15:0] SMP_LINK_BASE = 16'h1000;
localparam [15:0] SMP_LINK_STRIDE = 16'h0020;
localparam [15:0] SMP_LNK_CFG = 16'h0000;
localparam [15:0] SMP_LNK_CMD = 16'h0004;
localparam [15:0] SMP_LNK_STATUS = 16'h0008;
localparam [15:0] SMP_LNK_STICKY = 16'h000C;
localparam [15:0] SMP_LNK_COUNT = 16'h0010;
localparam [15:0] SMP_LNK_BCID = 16'h0014;

// CALIBRATION ENGINE
localparam [15:0] SMP_CAL_BASE = 16'h2000;
localparam [15:0] SMP_CAL_CFG = 16'h2000;
localparam [15:0] SMP_CAL_CMD = 16'h2004;
localparam [15:0] SMP_CAL_STATUS = 16'h2008;
localparam [15:0] SMP_CAL_STICKY = 16'h200C;
localparam [15:0] SMP_CAL_SEL = 16'h2010;  // four words
localparam [15:0] SMP_CAL_LAST = 16'h2020;
localparam [15:0] SMP_CAL_AGES = 16'h2024;
localparam [15:0] SMP_CAL_RESULT = 16'h2100;  // one word per link

// LEVEL-1 PIPELINE AND READOUT
localparam [15:0] SMP_L1_BASE = 16'h3000;
localparam [15:0] SMP_L1_CFG = 16'h3000;
localparam [15:0] SMP_L1_STATUS = 16'h3004;
localparam [15:0] SMP_L1_EVCNT = 16'h3008;
localparam [15:0] SMP_L1_OVF = 16'h300C;
localparam [15:0] SMP_L1_STICKY = 16'h3010;
localparam [15:0] SMP_L1_ECC_CNT = 16'h3014;
localparam [15:0] SMP_L1_PAR_CNT = 16'h3018;
localparam [15:0] SMP_L1_ECC_ADDR = 16'h301C;
localparam [15:0] SMP_L1_INJ = 16'h3020;
localparam [15:0] SMP_L1_CMD = 16'h3024;

// OVERLAP TABLE, at SMP_OVL_BASE + 4 * (boundary * OVL_PAIRS + entry)
localparam [15:0] SMP_OVL_BASE = 16'h4000;

// ISOLATION TABLES, boundary entries at SMP_ISO_BASE + 4 * (boundary *
// ISO_PAIRS + entry), same-link entries at SMP_ISO_SELF_BASE + 4 * (type *
// ISO_SELF + entry)
localparam [15:0] SMP_ISO_BASE = 16'h5000;
localparam [15:0] SMP_ISO_SELF_BASE = 16'h5800;

// CROSS-CHIP TABLES, overlap entries at SMP_XCH_OVL_BASE + 4 * ((4 * end +
// boundary) * OVL_PAIRS + entry), isolation entries at SMP_XCH_ISO_BASE + 4 *
// ((4 * end + boundary) * ISO_PAIRS + entry)
localparam [15:0] SMP_XCH_OVL_BASE = 16'h5C00;
localparam [15:0] SMP_XCH_ISO_BASE = 16'h5C80;

// RATE COUNTERS, counter i of the snapshot at SMP_RATE_CNT_BASE + 4 * i
localparam [15:0] SMP_RATE_BASE = 16'h6000;
localparam [15:0] SMP_RATE_CFG = 16'h6000;
localparam [15:0] SMP_RATE_CMD = 16'h6004;
localparam [15:0] SMP_RATE_STATUS = 16'h6008;
localparam [15:0] SMP_RATE_XINGS = 16'h600C;
localparam [15:0] SMP_RATE_STICKY = 16'h6010;
localparam [15:0] SMP_RATE_CNT_BASE = 16'h6400;

// SNAPSHOT AND PLAYBACK MEMORY, word w of entry e of the memory window at
// SMP_SPY_MEM_BASE + SMP_SPY_MEM_ENTRY_STRIDE * e + 4 * w
localparam [15:0] SMP_SPY_BASE = 16'h7000;
localparam [15:0] SMP_SPY_CFG = 16'h7000;
localparam [15:0] SMP_SPY_BCID = 16'h7004;
localparam [15:0] SMP_SPY_LEN = 16'h7008;
localparam [15:0] SMP_SPY_CMD = 16'h700C;
localparam [15:0] SMP_SPY_STATUS = 16'h7010;
localparam [15:0] SMP_SPY_STICKY = 16'h7014;
localparam [15:0] SMP_SPY_MEM_BASE = 16'h8000;
localparam [15:0] SMP_SPY_MEM_ENTRY_STRIDE = 16'h0080;
localparam [15:0] SMP_SPY_MEM_FLAGS_OFFSET = 16'h0040;  // flags word inside an entry

// TIM_CFG
localparam integer SMP_TIM_CFG_PHASE_LSB = 0;
// LINK_CFG
localparam integer SMP_LINK_CFG_LOCK_LOSS_LSB = 0;
localparam [3:0] SMP_LOCK_LOSS_DEFAULT = 4'd4;
// TIM_STATUS
localparam integer SMP_TIM_STATUS_RUN = 0;
localparam integer SMP_TIM_STATUS_BC_LSB = 16;
// CMD
localparam integer SMP_CMD_ALIGN_ALL = 0;
localparam integer SMP_CMD_SNAP_ALL = 1;
localparam integer SMP_CMD_PRBS_CLEAR = 2;
localparam integer SMP_CMD_PRBS_SNAP = 3;
// STICKY, IRQ_MASK and IRQ_STATUS
localparam integer SMP_IRQ_BCR_PHASE = 0;
localparam integer SMP_IRQ_BCR_ORBIT = 1;
localparam integer SMP_IRQ_CRC_ERR = 2;
localparam integer SMP_IRQ_BCID_ERR = 3;
localparam integer SMP_IRQ_RX_ERR = 4;
localparam integer SMP_IRQ_LINK_DOWN = 5;
localparam integer SMP_IRQ_CAL_DONE = 6;
localparam integer SMP_IRQ_L1_OVERFLOW = 7;
localparam integer SMP_IRQ_L1_CORRECTED = 8;
localparam integer SMP_IRQ_L1_UNCORRECTABLE = 9;
localparam integer SMP_IRQ_L1_PARITY = 10;
localparam integer SMP_IRQ_XL_ERR = 11;
localparam integer SMP_IRQ_XU_ERR = 12;
localparam integer SMP_IRQ_RATE_READY = 13;
localparam integer SMP_IRQ_RATE_SKIPPED = 14;
localparam integer SMP_IRQ_SPY_DONE = 15;
localparam integer SMP_IRQ_W = 16;
// STICKY bits of the exchange
localparam integer SMP_STICKY_XL_ERR = 2;
localparam integer SMP_STICKY_XU_ERR = 3;

// LNK_CFG
localparam integer SMP_LNK_CFG_MASK = 0;
localparam integer SMP_LNK_CFG_AUTO = 1;
localparam integer SMP_LNK_CFG_PRBS = 2;
localparam integer SMP_LNK_CFG_PRBS15 = 3;  // pattern, 0 PRBS-7, 1 PRBS-15
localparam integer SMP_LNK_CFG_DELAY_LSB = 4;
localparam integer SMP_LNK_CFG_OFFSET_LSB = 8;
localparam integer SMP_LNK_CFG_BCID_OFS_LSB = 16;
localparam [31:0] SMP_LNK_CFG_RESET = 32'h0000_0542;
// LNK_CMD
localparam integer SMP_LNK_CMD_ALIGN = 0;
localparam integer SMP_LNK_CMD_SNAP = 1;
// LNK_STATUS
localparam integer SMP_LNK_ST_RESET = 0;
localparam integer SMP_LNK_ST_LOCK = 1;
localparam integer SMP_LNK_ST_RUN = 2;
localparam integer SMP_LNK_ST_START_MISSED = 3;
localparam integer SMP_LNK_ST_ALIGN_BUSY = 4;
localparam integer SMP_LNK_ST_ALIVE = 5;
localparam integer SMP_LNK_ST_ADMITTED = 6;
localparam integer SMP_LNK_ST_UP = 7;
localparam integer SMP_LNK_ST_SNAP_PEND = 8;
localparam integer SMP_LNK_ST_PRBS_LOCK = 9;
localparam integer SMP_LNK_ST_PRBS_UNLOCKED = 10;
// LNK_STICKY
localparam integer SMP_LNK_STK_CRC = 0;
localparam integer SMP_LNK_STK_BCID = 1;
localparam integer SMP_LNK_STK_RX = 2;
localparam integer SMP_LNK_STK_DOWN = 3;
localparam integer SMP_LNK_STK_W = 4;
// LNK_COUNT
localparam integer SMP_LNK_COUNT_CODE_LSB = 0;
localparam integer SMP_LNK_COUNT_FRAME_LSB = 8;
localparam integer SMP_LNK_COUNT_PRBS_LSB = 0;  // 16 bits, PRBS mode
// LNK_BCID
localparam integer SMP_LNK_BCID_OK = 12;
localparam integer SMP_LNK_BCID_VALID = 16;
// OVERLAP ENTRY, also the isolation entries
localparam integer SMP_OVL_ROI_A_LSB = 0;
localparam integer SMP_OVL_ROI_B_LSB = 8;
localparam integer SMP_OVL_EN = 16;
// ISO_PT_MIN
localparam integer SMP_ISO_PT_MIN_LSB = 0;
// XCH_CFG
localparam integer SMP_XCH_CFG_XL_EN = 0;
localparam integer SMP_XCH_CFG_XU_EN = 1;
// XCH_CNT
localparam integer SMP_XCH_CNT_XL_LSB = 0;
localparam integer SMP_XCH_CNT_XU_LSB = 16;
// CROSS-CHIP ENTRY
localparam integer SMP_XCH_ROI_LSB = 0;
localparam integer SMP_XCH_EN = 16;
// CAL_CFG
localparam integer SMP_CAL_CFG_MODE = 0;  // 0 minimum latency, 1 target
localparam integer SMP_CAL_CFG_OBSERVE_LSB = 8;
localparam integer SMP_CAL_CFG_RETRIES_LSB = 16;
localparam [31:0] SMP_CAL_CFG_RESET = 32'h0003_1000;
// CAL_CMD
localparam integer SMP_CAL_CMD_START = 0;
// CAL_STATUS
localparam integer SMP_CAL_STATUS_BUSY = 0;
localparam integer SMP_CAL_STATUS_LINK_LSB = 8;
localparam integer SMP_CAL_STATUS_STEP_LSB = 16;
// CAL_STICKY
localparam integer SMP_CAL_STICKY_DONE = 0;
localparam integer SMP_CAL_STICKY_FAILED = 1;
// CAL_LAST
localparam integer SMP_CAL_LAST_LINK_LSB = 0;
localparam integer SMP_CAL_LAST_RESULT_LSB = 8;
localparam integer SMP_CAL_LAST_BORDER_LSB = 12;
localparam integer SMP_CAL_LAST_WINDOW_LSB = 16;
localparam integer SMP_CAL_LAST_RESTORED = 24;
// CAL_AGES
localparam integer SMP_CAL_AGES_MIN_LSB = 0;
localparam integer SMP_CAL_AGES_OLD_LSB = 16;
// CAL_RESULT codes
localparam [2:0] SMP_CAL_NONE = 3'd0;
localparam [2:0] SMP_CAL_DONE = 3'd1;
localparam [2:0] SMP_CAL_NO_BORDER = 3'd2;
localparam [2:0] SMP_CAL_NO_WINDOW = 3'd3;
localparam [2:0] SMP_CAL_TARGET_OUTSIDE = 3'd4;
localparam [2:0] SMP_CAL_LINK_ERRORS = 3'd5;
localparam [2:0] SMP_CAL_TIMEOUT = 3'd6;
localparam [2:0] SMP_CAL_PENDING = 3'd7;
// L1_CFG
localparam integer SMP_L1_CFG_LATENCY_LSB = 0;
localparam integer SMP_L1_CFG_WINDOW_LSB = 8;
localparam integer SMP_L1_CFG_BUSY_THR_LSB = 12;
localparam [31:0] SMP_L1_CFG_RESET = 32'h0000_6164;
// L1_STATUS
localparam integer SMP_L1_STATUS_EVENTS_LSB = 0;
localparam integer SMP_L1_STATUS_BUSY = 4;
localparam integer SMP_L1_STATUS_FILLED = 5;
localparam integer SMP_L1_STATUS_INJ_PEND = 6;
localparam integer SMP_L1_STATUS_PAR_PEND = 7;
// L1_STICKY
localparam integer SMP_L1_STICKY_OVERFLOW = 0;
localparam integer SMP_L1_STICKY_CORRECTED = 1;
localparam integer SMP_L1_STICKY_UNCORRECTABLE = 2;
localparam integer SMP_L1_STICKY_PARITY = 3;
// L1_ECC_CNT
localparam integer SMP_L1_ECC_CNT_CORRECTED_LSB = 0;
localparam integer SMP_L1_ECC_CNT_UNCORRECTABLE_LSB = 16;
// L1_ECC_ADDR
localparam integer SMP_L1_ECC_ADDR_XING_LSB = 0;
localparam integer SMP_L1_ECC_ADDR_WORD = 8;
localparam integer SMP_L1_ECC_ADDR_COL = 9;
localparam integer SMP_L1_ECC_ADDR_UNCORRECTABLE = 12;
// L1_INJ
localparam integer SMP_L1_INJ_BIT_LSB = 0;
localparam integer SMP_L1_INJ_BIT2_LSB = 8;
localparam integer SMP_L1_INJ_COL = 16;
localparam integer SMP_L1_INJ_WORD = 17;
localparam integer SMP_L1_INJ_DOUBLE = 18;
// L1_CMD
localparam integer SMP_L1_CMD_INJ = 0;
localparam integer SMP_L1_CMD_PAR = 1;
// RATE_CFG
localparam integer SMP_RATE_CFG_EN = 0;
localparam integer SMP_RATE_CFG_HOLD = 1;
localparam integer SMP_RATE_CFG_LINK_LSB = 8;
localparam integer SMP_RATE_CFG_ORBITS_LSB = 16;
localparam [31:0] SMP_RATE_CFG_RESET = 32'h0001_0000;
// RATE_CMD
localparam integer SMP_RATE_CMD_SNAP = 0;
// RATE_STATUS
localparam integer SMP_RATE_STATUS_SEQ_LSB = 0;
localparam integer SMP_RATE_STATUS_ACTIVE = 16;
localparam integer SMP_RATE_STATUS_DRAIN = 17;
localparam integer SMP_RATE_STATUS_SNAP_PEND = 18;
// RATE_STICKY
localparam integer SMP_RATE_STICKY_READY = 0;
localparam integer SMP_RATE_STICKY_SKIPPED = 1;
// SPY_CFG
localparam integer SMP_SPY_CFG_GROUP_LSB = 0;
localparam integer SMP_SPY_CFG_TRIG_BCID = 8;
localparam integer SMP_SPY_CFG_TRIG_ERR = 9;
localparam integer SMP_SPY_CFG_START = 12;
localparam integer SMP_SPY_CFG_LOOP = 13;
localparam integer SMP_SPY_CFG_POST_LSB = 16;
// SPY_LEN
localparam [5:0] SMP_SPY_LEN_RESET = 6'd32;
// SPY_CMD
localparam integer SMP_SPY_CMD_ARM = 0;
localparam integer SMP_SPY_CMD_TRIG = 1;
localparam integer SMP_SPY_CMD_PLAY = 2;
localparam integer SMP_SPY_CMD_STOP = 3;
// SPY_STATUS
localparam integer SMP_SPY_STATUS_STATE_LSB = 0;
localparam integer SMP_SPY_STATUS_TRIGGERED = 2;
localparam integer SMP_SPY_STATUS_WRAPPED = 3;
localparam integer SMP_SPY_STATUS_TRIG_ENTRY_LSB = 8;
localparam integer SMP_SPY_STATUS_LAST_ENTRY_LSB = 16;
localparam integer SMP_SPY_STATUS_TRIG_SRC_LSB = 24;
localparam [1:0] SMP_SPY_STATE_IDLE = 2'd0;
localparam [1:0] SMP_SPY_STATE_RECORDING = 2'd1;
localparam [1:0] SMP_SPY_STATE_WAITING = 2'd2;
localparam [1:0] SMP_SPY_STATE_PLAYING = 2'd3;
localparam [1:0] SMP_SPY_SRC_CMD = 2'd1;
localparam [1:0] SMP_SPY_SRC_BCID = 2'd2;
localparam [1:0] SMP_SPY_SRC_ERR = 2'd3;
// SPY_STICKY
localparam integer SMP_SPY_STICKY_DONE = 0;
// Flags word of an entry
localparam integer SMP_SPY_FLAGS_GOOD_LSB = 0;
localparam integer SMP_SPY_FLAGS_ADMITTED_LSB = 8;
localparam integer SMP_SPY_FLAGS_BC_LSB = 16;
localparam integer SMP_SPY_FLAGS_W = 28;
