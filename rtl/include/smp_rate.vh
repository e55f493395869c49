// Rate counter sizes and registers, included after smp_build.vh.

// COUNTER INDEX
localparam integer SMP_RATE_NCNT = 2 * SMP_NL + 51;
localparam integer SMP_RATE_USED = 0;  // per link
localparam integer SMP_RATE_REMOVED = SMP_NL;  // per link
localparam integer SMP_RATE_MULT1 = 2 * SMP_NL;  // thresholds 1..15
localparam integer SMP_RATE_MULT2 = 2 * SMP_NL + 15;
localparam integer SMP_RATE_PT = 2 * SMP_NL + 30;  // pt codes 1..15
localparam integer SMP_RATE_XINGS = 2 * SMP_NL + 45;
localparam integer SMP_RATE_REMOVED_ONE = 2 * SMP_NL + 46;
localparam integer SMP_RATE_REMOVED_MANY = 2 * SMP_NL + 47;
localparam integer SMP_RATE_NOT_ISO = 2 * SMP_NL + 48;
localparam integer SMP_RATE_XL_USED = 2 * SMP_NL + 49;
localparam integer SMP_RATE_XU_USED = 2 * SMP_NL + 50;

// BANK WORDS
// Two counters per word of the main macro, and the counters past 256 one per
// word of a second macro, flushed beside the main words of the same address.
localparam integer SMP_RATE_MAIN_CNT = (SMP_RATE_NCNT > 256) ? 256 : SMP_RATE_NCNT;
localparam integer SMP_RATE_EXTRA_CNT = SMP_RATE_NCNT - SMP_RATE_MAIN_CNT;
localparam integer SMP_RATE_WORDS = (SMP_RATE_MAIN_CNT + 1) / 2;  // words of one flush pass
localparam integer SMP_RATE_WORD_W = (SMP_RATE_WORDS > 64) ? 7 : (SMP_RATE_WORDS > 32) ? 6 : 5;
localparam integer SMP_RATE_LANES = 3;  // main low, main high, second macro

// ACCUMULATOR DEPTH
// The longest an accumulator collects is in the set that starts at an ending
// boundary: the drain of the other set takes WORDS + 2 cycles from cycle 0,
// and the first pass into the new bank another WORDS cycles. Increments land
// from cycle 2 of a crossing, so at most (2 * WORDS - 2) / 11 + 1 crossings
// reach one accumulator between its flushes. One crossing of margin is added.
localparam integer SMP_RATE_HOLD_XINGS = (2 * SMP_RATE_WORDS + 10) / SMP_CYC_PER_XING + 1;
localparam integer SMP_RATE_ACC_MAX_W = rate_bits(SMP_NCAND * SMP_RATE_HOLD_XINGS);  // NOT_ISO
localparam integer SMP_RATE_DRAIN_CYCLES = SMP_RATE_WORDS + 2;  // cycle 0 to the publish edge

// REGISTERS, word addresses inside the 4 KB region
localparam [9:0] SMP_RATE_REG_CFG = 10'h000;
localparam [9:0] SMP_RATE_REG_CMD = 10'h001;
localparam [9:0] SMP_RATE_REG_STATUS = 10'h002;
localparam [9:0] SMP_RATE_REG_XINGS = 10'h003;
localparam [9:0] SMP_RATE_REG_STICKY = 10'h004;
localparam [9:0] SMP_RATE_REG_CNT = 10'h100;  // first counter
localparam [31:0] SMP_RATE_CFG_RESET = 32'h0001_0000;
localparam integer SMP_RATE_CFG_EN = 0;
localparam integer SMP_RATE_CFG_HOLD = 1;
localparam integer SMP_RATE_CFG_LINK_LSB = 8;
localparam integer SMP_RATE_CFG_ORBITS_LSB = 16;
localparam integer SMP_RATE_CMD_SNAP = 0;
localparam integer SMP_RATE_STATUS_ACTIVE = 16;
localparam integer SMP_RATE_STATUS_DRAIN = 17;
localparam integer SMP_RATE_STATUS_SNAP_PEND = 18;
localparam integer SMP_RATE_STICKY_READY = 0;
localparam integer SMP_RATE_STICKY_SKIPPED = 1;

// Bits that hold 0 to value
function integer rate_bits;
  input integer value;
  integer width;
  begin
    width = 1;
    while ((1 << width) <= value) width = width + 1;
    rate_bits = width;
  end
endfunction
