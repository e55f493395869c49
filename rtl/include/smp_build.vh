// Build-derived sizes, included after the NUM_BARREL and NUM_ENDCAP parameters.

// LINKS AND CANDIDATES
localparam integer SMP_NB = NUM_BARREL;
localparam integer SMP_NE = NUM_ENDCAP;
localparam integer SMP_NL = NUM_BARREL + NUM_ENDCAP;
localparam integer SMP_NCAND = 2 * NUM_BARREL + 4 * NUM_ENDCAP;
localparam integer SMP_IDX_W = (SMP_NCAND > 256) ? 9 : (SMP_NCAND > 128) ? 8 :
                               (SMP_NCAND > 64) ? 7 : (SMP_NCAND > 32) ? 6 : 5;

// SLICES
localparam integer SMP_NUM_SLICES = 4;
localparam integer SMP_NB_SLICE = NUM_BARREL / 4;  // barrel links per slice
localparam integer SMP_NE_SLICE = NUM_ENDCAP / 4;  // endcap links per slice
localparam integer SMP_KPS = 2 * SMP_NB_SLICE + 4 * SMP_NE_SLICE;  // keys per slice

// CANDIDATE RECORD {pt, ~index, not_iso, flags, roi}, all zero when not valid
localparam integer SMP_REC_ROI_LSB = 0;
localparam integer SMP_REC_FLAGS_LSB = 8;
localparam integer SMP_REC_NOT_ISO = 12;
localparam integer SMP_REC_IDXN_LSB = 13;
localparam integer SMP_REC_PT_LSB = 13 + SMP_IDX_W;
localparam integer SMP_REC_W = 17 + SMP_IDX_W;
localparam integer SMP_KEY_W = 4 + SMP_IDX_W;  // compared bits, the top of the record

// TRIGGER PATH CYCLES, counted from the strobe
// The cross-chip vetoes are known from cycle 4, so the 24 edge keys go into
// the last slice when it holds them all, and into the last two slices one
// cycle later otherwise.
localparam integer SMP_SLICE_START = (SMP_KPS >= 24) ? 1 : 2;  // cycle of the slice 0 keys
localparam integer SMP_SLICE_LEVELS = (SMP_KPS > 44) ? 22 : (SMP_KPS > 22) ? 17 : 12;
// The sorter result is held from cycle SMP_TX_START - 1. The output formatter
// registers every TX word once more, so the ports are driven from flops.
localparam integer SMP_TX_START = SMP_SLICE_START + 1 + 3 + (SMP_SLICE_LEVELS + 1) / 2 + 6;

// EDGE LINKS, boundary k of end x; the other links of a type come first in
// the slice order
localparam integer SMP_HB = NUM_BARREL / 2;
localparam integer SMP_HE = NUM_ENDCAP / 2;
localparam integer SMP_XCH_LINK_L0 = 0;  // barrel side 0, sector 0
localparam integer SMP_XCH_LINK_L1 = SMP_HB;
localparam integer SMP_XCH_LINK_L2 = NUM_BARREL;  // endcap side 0, sector 0
localparam integer SMP_XCH_LINK_L3 = NUM_BARREL + SMP_HE;
localparam integer SMP_XCH_LINK_U0 = SMP_HB - 1;  // barrel side 0, sector HB-1
localparam integer SMP_XCH_LINK_U1 = NUM_BARREL - 1;
localparam integer SMP_XCH_LINK_U2 = NUM_BARREL + SMP_HE - 1;
localparam integer SMP_XCH_LINK_U3 = NUM_BARREL + NUM_ENDCAP - 1;

// SNAPSHOT AND PLAYBACK GROUPS of eight links, barrel links first
localparam integer SMP_SPY_LINKS = 8;
localparam integer SMP_SPY_GROUPS = (NUM_BARREL + NUM_ENDCAP) / SMP_SPY_LINKS;

// OVERLAP BOUNDARIES: barrel ring, endcap ring, barrel to endcap
localparam integer SMP_NBOUND = NUM_BARREL + 2 * NUM_ENDCAP;
