// Shared widths, latencies and field positions of the data path.

// VARIANTS
localparam integer AG_VARIANT_S = 0;
localparam integer AG_VARIANT_A = 1;

// LANES AND SAMPLES
localparam integer AG_NLANE = 4;  // samples per word
localparam integer AG_SW = 7;  // ADC sample, two's complement
localparam integer AG_CW = 8;  // conditioned sample, same LSB as the ADC
localparam integer AG_YW = 8;  // equalized sample
localparam integer AG_LW = 8;  // reference level, same scale as AG_YW
localparam integer AG_WORD_W = AG_NLANE * AG_SW;
localparam integer AG_CWORD_W = AG_NLANE * AG_CW;
localparam integer AG_YWORD_W = AG_NLANE * AG_YW;

// EQUALIZER
localparam integer AG_NTAP = 11;
localparam integer AG_COEF_W = 10;  // signed, AG_COEF_FRAC fraction bits
localparam integer AG_COEF_FRAC = 7;
localparam integer AG_COEF_BUS_W = AG_NTAP * AG_COEF_W;

// LEVELS AND TARGET
localparam integer AG_NLVL = 16;
localparam integer AG_LVL_BUS_W = AG_NLVL * AG_LW;
localparam integer AG_TAP_W = 4;  // PR target tap, unsigned
localparam integer AG_TARGET_W = 5 * AG_TAP_W;
localparam integer AG_LVL_SHIFT = 3;  // ideal level = (sum of signed taps) << 3

// TRELLIS
localparam integer AG_NSTATE = 10;
localparam integer AG_NPATH = 68;

// TIMING LOOP
localparam integer AG_DCO_W = 14;
localparam integer AG_GAIN_W = 4;  // every loop gain is a right shift
localparam integer AG_INTEG_W = 32;  // loop integrator readback, unsigned, zero-extended

// SHADOW GROUPS, bit positions in the commit mask
localparam integer AG_GRP_COEF = 0;
localparam integer AG_GRP_LEVEL = 1;
localparam integer AG_GRP_LOOP = 2;
localparam integer AG_GRP_ADAPT = 3;
localparam integer AG_NGRP = 4;

// LOOP GAIN WORD, fields of the committed loop gain register
localparam integer AG_LG_KP_ACQ = 0;
localparam integer AG_LG_KI_ACQ = 4;
localparam integer AG_LG_KP_TRK = 8;
localparam integer AG_LG_KI_TRK = 12;
localparam integer AG_LG_DC = 16;
localparam integer AG_LG_ASYM = 20;
localparam integer AG_LOOP_GAIN_W = 24;

// SYNC DETECTOR, pairs of runs in eighths of a sample
localparam integer AG_TR_TOTAL_W = 10;  // pair total
localparam integer AG_TR_RANK_W = 10;  // pair rank, twice the total less the imbalance
localparam integer AG_TR_PAIR_DIST_W = 10;  // reference point of a pair to the next word
localparam [9:0] AG_TR_SEARCH_WORDS = 10'd512;  // one frame plus the capture range

// ADAPTATION WORD, gains and enables of the committed adaptation register
localparam integer AG_AD_MU = 0;
localparam integer AG_AD_LVL = 4;
localparam integer AG_AD_LMS_EN = 8;
localparam integer AG_AD_LVL_EN = 9;
localparam integer AG_ADAPT_W = 10;

// EQUALIZER ERROR, per word, for the quality measure
localparam integer AG_ERRSQ_W = 18;  // sum over the lanes of (y - ideal level)^2

// ADAPTATION
localparam integer AG_D_LMS = 28;  // words from a gradient to its update, counted at cond_word_s3
localparam integer AG_D_LVL = 22;  // words from a level error to its update, counted at eq_word_s4
localparam integer AG_MU_W = 4;
localparam integer AG_LVL_GAIN_W = 4;
localparam integer AG_ERR_W = 9;  // y - ideal level, codes
localparam integer AG_QERR_W = 5;  // quantized error, units of 4 codes
localparam integer AG_QERR_SHIFT = 2;
localparam integer AG_GRAD_W = 15;  // block gradient of one tap
localparam integer AG_COEF_ACC_W = 26;  // coefficient accumulator, 23 fraction bits
localparam integer AG_COEF_ACC_SHIFT = 16;  // accumulator bits below the coefficient LSB
localparam integer AG_LVL_ACC_W = 16;  // level accumulator, 8 fraction bits
localparam integer AG_LVL_ACC_SHIFT = 8;
localparam integer AG_BUNDLE_W = AG_NLANE + 1;  // decisions and defect flag of one word
localparam integer AG_BUNDLE_FIFO_AW = 4;  // 16 bundles, enough for variant A

// Five-bit NRZ pattern of each level index, a(k) in bit 0
localparam [AG_NLVL*5-1:0] AG_LVL_PATTERNS = {
  5'b11111,
  5'b11110,
  5'b11100,
  5'b11001,
  5'b11000,
  5'b10011,
  5'b10001,
  5'b10000,
  5'b01111,
  5'b01110,
  5'b01100,
  5'b00111,
  5'b00110,
  5'b00011,
  5'b00001,
  5'b00000
};

// AXI4-STREAM SIDEBAND
localparam integer AG_TDATA_W = 8;
localparam integer AG_TUSER_W = 12;
localparam integer AG_TU_DEFECT = 0;
localparam integer AG_TU_NOLOCK = 1;
localparam integer AG_TU_GAP = 2;
localparam integer AG_TU_COMMIT = 3;
localparam integer AG_TU_COUNT = 4;  // [11:4], beats dropped before this one
localparam integer AG_GAP_COUNT_W = 8;

// LATENCIES in core cycles of valid words
localparam integer AG_LAT_COND = 3;  // adc_data edge to ag_cond output
localparam integer AG_LAT_EQ = 4;  // ag_eq input to output
localparam integer AG_LAT_VIT = 18;  // ag_vit input to guarded decisions
localparam integer AG_LAT_OUT = 1;  // ag_out input to m_axis
localparam integer AG_LAT_S = AG_LAT_COND + AG_LAT_EQ + AG_LAT_VIT + AG_LAT_OUT;
localparam integer AG_LAT_DCO = 2;  // dco_word change to sampling, testbench DCO

// OUTPUT
localparam integer AG_OUT_FIFO_DEPTH = 4;  // variant A, behind the presented beat

// INTERPOLATOR
localparam integer AG_NCO_W = 16;  // positions, steps and spacings, unsigned
localparam integer AG_NCO_FRAC = 14;  // 1.0 ADC sample is 1 << AG_NCO_FRAC
localparam integer AG_INTERP_PHASE_W = 6;  // rows of the coefficient table
localparam integer AG_INTERP_COEF_FRAC = 8;  // fraction bits of every table coefficient
localparam integer AG_INTERP_OUTER_W = 5;  // -h0 and -h3, never negative
localparam integer AG_INTERP_INNER_W = 8;  // h1 and h2, never negative
localparam integer AG_INTERP_TABLE_W = 2 * AG_INTERP_OUTER_W + 2 * AG_INTERP_INNER_W;
localparam integer AG_INTERP_ACC_W = 16;
localparam integer AG_INTERP_COUNT_W = 3;  // channel samples per clock, 1 to 4
localparam integer AG_LAT_INTERP = 3;  // NCO step edge to interp_valid
