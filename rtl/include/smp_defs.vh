// Build-independent constants of the block.

// CLOCKING
localparam integer SMP_CYC_PER_XING = 11;  // system cycles per crossing
localparam integer SMP_PHASE_W = 4;
localparam integer SMP_PHASE_LAST = 10;
localparam integer SMP_WORDS_PER_FRAME = 8;  // link words per crossing
localparam integer SMP_PULSE_CYCLES = 4;  // alignment pulse stretch
localparam integer SMP_SLOTS = 8;  // synchronization buffer depth
localparam integer SMP_PTR_W = 3;
localparam integer SMP_DELAY_W = 3;

// BUNCH COUNTER
localparam integer SMP_BCID_W = 12;
localparam [11:0] SMP_ORBIT_DEFAULT = 12'd3564;
localparam [11:0] SMP_ORBIT_MIN = 12'd16;

// LINK TYPES
localparam integer SMP_TYPE_BARREL = 0;
localparam integer SMP_TYPE_ENDCAP = 1;
localparam integer SMP_CAND_BARREL = 2;
localparam integer SMP_CAND_ENDCAP = 4;

// LINK WORDS
localparam [7:0] SMP_K28_5 = 8'hBC;
localparam [7:0] SMP_K29_7 = 8'hFD;
localparam [7:0] SMP_D5_6 = 8'hC5;
localparam [15:0] SMP_PAD_WORD = {SMP_D5_6, SMP_K28_5};
localparam [1:0] SMP_PAD_CHARISK = 2'b01;
localparam [1:0] SMP_EOF_CHARISK = 2'b01;

// CANDIDATE WORD
localparam integer SMP_ROI_LSB = 0;
localparam integer SMP_ROI_W = 8;
localparam integer SMP_PT_LSB = 8;
localparam integer SMP_PT_W = 4;
localparam integer SMP_CFLAGS_LSB = 12;
localparam integer SMP_CFLAGS_W = 4;

// FLAGS AND BCID WORD
localparam integer SMP_FBCID_LSB = 0;
localparam integer SMP_GFLAGS_LSB = 12;
localparam integer SMP_GFLAGS_W = 4;

// CRC-8, MSB first, no reflection, no final inversion
localparam [7:0] SMP_CRC_POLY = 8'h07;
localparam [7:0] SMP_CRC_INIT = 8'h00;

// MULTIPLICITY
localparam integer SMP_NUM_THR = 15;
localparam integer SMP_MULT_W = 3;
localparam integer SMP_MULT_VEC_W = SMP_NUM_THR * SMP_MULT_W;

// OUTPUT FRAMES
localparam integer SMP_TX_W = 64;
localparam integer SMP_TX_WORDS = 11;
localparam integer SMP_NUM_OUT = 16;  // sorted candidates sent
localparam integer SMP_TX_CAND_W = 32;  // field of one sorted candidate in TX0
localparam integer SMP_TX_IDX_LSB = 16;
localparam integer SMP_TX_IDX_W = 9;
localparam integer SMP_TX_NOT_ISO = 25;
localparam integer SMP_TX1_XL_USED = 45;  // TX1 word 0, exchange used at the lower end
localparam integer SMP_TX1_XU_USED = 46;
localparam integer SMP_TX1_PLAYBACK = 47;  // TX1 word 0, crossing carried played data

// APB
localparam integer SMP_APB_AW = 16;
localparam integer SMP_APB_DW = 32;

// OVERLAP TABLE
localparam integer SMP_OVL_PAIRS = 2;  // entries per boundary
localparam integer SMP_OVL_ENTRY_W = 17;
localparam integer SMP_RBUS_AW = 10;

// ISOLATION TABLES, entries of the same format as the overlap table
localparam integer SMP_ISO_PAIRS = 2;  // entries per boundary
localparam integer SMP_ISO_SELF = 2;  // same-link entries per link type

// CANDIDATE EXCHANGE
localparam integer SMP_XCH_ENDS = 2;  // 0 lower end (sector 0), 1 upper end (sector H-1)
localparam integer SMP_XCH_BOUNDS = 4;  // edge boundaries per end: barrel 0, barrel 1, endcap 0, endcap 1
localparam integer SMP_XCH_CAND = 12;  // edge candidates per end
localparam integer SMP_XCH_NCAND = SMP_XCH_ENDS * SMP_XCH_CAND;
localparam integer SMP_XCH_OVL_ENTRIES = SMP_XCH_BOUNDS * SMP_OVL_PAIRS;  // per end
localparam integer SMP_XCH_ISO_ENTRIES = SMP_XCH_BOUNDS * SMP_ISO_PAIRS;
localparam integer SMP_XCH_ENTRY_W = 9;  // ROI_LOCAL and EN as stored
// exchange word: group A, then the CRC of group A as group B
localparam integer SMP_XCH_PT_LSB = 0;  // 4 bits per overlap entry
localparam integer SMP_XCH_ISO_LSB = SMP_XCH_PT_LSB + SMP_PT_W * SMP_XCH_OVL_ENTRIES;
localparam integer SMP_XCH_BCID_LSB = SMP_XCH_ISO_LSB + SMP_XCH_ISO_ENTRIES;
localparam integer SMP_XCH_MARK = SMP_XCH_BCID_LSB + SMP_BCID_W;
localparam integer SMP_XCH_END = SMP_XCH_MARK + 1;
localparam integer SMP_XCH_PLAYED = SMP_XCH_END + 1;
localparam integer SMP_XCH_A_W = SMP_XCH_PLAYED + 1;  // 55
localparam integer SMP_XCH_CRC_BYTES = (SMP_XCH_A_W + 7) / 8;  // 7, bits above group A taken as zero
localparam integer SMP_XCH_CRC_LSB = SMP_XCH_A_W;
localparam integer SMP_XCH_W = SMP_XCH_A_W + 8;  // 63
