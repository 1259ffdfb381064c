// Shadow and committed copies of the coefficient, level, gain and adaptation groups.
module ag_regs_bank (
    clk,
    rst_n,
    bank_write,
    bank_coef,
    bank_level,
    bank_loop_gain,
    bank_adapt,
    bank_index,
    bank_wmask,
    bank_wbits,
    bank_commit,
    bank_mask,
    bank_shadow_coef,
    bank_shadow_level,
    bank_shadow_loop_gain,
    bank_shadow_adapt,
    regs_coef,
    regs_level,
    regs_loop_gain,
    regs_adapt
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer INDEX_W = 4;  // register index inside a 64-byte block
  localparam integer BYTES_W = AG_LOOP_GAIN_W;  // widest shadow register

  input wire clk;
  input wire rst_n;
  input wire bank_write;
  input wire bank_coef;
  input wire bank_level;
  input wire bank_loop_gain;
  input wire bank_adapt;
  input wire [INDEX_W-1:0] bank_index;
  input wire [BYTES_W-1:0] bank_wmask;
  input wire [BYTES_W-1:0] bank_wbits;
  input wire bank_commit;
  input wire [AG_NGRP-1:0] bank_mask;
  output wire [AG_COEF_BUS_W-1:0] bank_shadow_coef;
  output wire [AG_LVL_BUS_W-1:0] bank_shadow_level;
  output wire [AG_LOOP_GAIN_W-1:0] bank_shadow_loop_gain;
  output wire [AG_ADAPT_W-1:0] bank_shadow_adapt;
  output wire [AG_COEF_BUS_W-1:0] regs_coef;
  output wire [AG_LVL_BUS_W-1:0] regs_level;
  output wire [AG_LOOP_GAIN_W-1:0] regs_loop_gain;
  output wire [AG_ADAPT_W-1:0] regs_adapt;

  reg  [ AG_COEF_BUS_W-1:0] shadow_coef_q;
  reg  [  AG_LVL_BUS_W-1:0] shadow_level_q;
  reg  [AG_LOOP_GAIN_W-1:0] shadow_loop_gain_q;
  reg  [    AG_ADAPT_W-1:0] shadow_adapt_q;
  reg  [ AG_COEF_BUS_W-1:0] committed_coef_q;
  reg  [  AG_LVL_BUS_W-1:0] committed_level_q;
  reg  [AG_LOOP_GAIN_W-1:0] committed_loop_gain_q;
  reg  [    AG_ADAPT_W-1:0] committed_adapt_q;

  wire [ AG_COEF_BUS_W-1:0] coef_reset;

  genvar tap;
  genvar lvl;

  // COEFFICIENTS
  generate
    for (tap = 0; tap < AG_NTAP; tap = tap + 1) begin : g_coef
      assign coef_reset[tap*AG_COEF_W+:AG_COEF_W] =
          (tap == AG_COEF_CENTER) ? AG_COEF_CENTER_RESET : {AG_COEF_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_coef_q[tap*AG_COEF_W+:AG_COEF_W] <= coef_reset[tap*AG_COEF_W+:AG_COEF_W];
        end else if (bank_write & bank_coef & (bank_index == tap)) begin
          shadow_coef_q[tap*AG_COEF_W+:AG_COEF_W] <=
              (shadow_coef_q[tap*AG_COEF_W+:AG_COEF_W] & ~bank_wmask[AG_COEF_W-1:0]) |
              bank_wbits[AG_COEF_W-1:0];
        end
      end
    end
  endgenerate

  // LEVELS
  generate
    for (lvl = 0; lvl < AG_NLVL; lvl = lvl + 1) begin : g_level
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_level_q[lvl*AG_LW+:AG_LW] <= AG_LEVEL_RESET[lvl*AG_LW+:AG_LW];
        end else if (bank_write & bank_level & (bank_index == lvl)) begin
          shadow_level_q[lvl*AG_LW+:AG_LW] <=
              (shadow_level_q[lvl*AG_LW+:AG_LW] & ~bank_wmask[AG_LW-1:0]) |
              bank_wbits[AG_LW-1:0];
        end
      end
    end
  endgenerate

  // GAINS AND ADAPTATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_loop_gain_q <= AG_LOOP_GAIN_RESET;
      shadow_adapt_q     <= AG_ADAPT_RESET;
    end else begin
      if (bank_write & bank_loop_gain) begin
        shadow_loop_gain_q <= (shadow_loop_gain_q & ~bank_wmask[AG_LOOP_GAIN_W-1:0]) |
            bank_wbits[AG_LOOP_GAIN_W-1:0];
      end
      if (bank_write & bank_adapt) begin
        shadow_adapt_q <= (shadow_adapt_q & ~bank_wmask[AG_ADAPT_W-1:0]) |
            bank_wbits[AG_ADAPT_W-1:0];
      end
    end
  end

  // COMMITTED COPY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_coef_q      <= coef_reset;
      committed_level_q     <= AG_LEVEL_RESET;
      committed_loop_gain_q <= AG_LOOP_GAIN_RESET;
      committed_adapt_q     <= AG_ADAPT_RESET;
    end else if (bank_commit) begin
      if (bank_mask[AG_GRP_COEF]) begin
        committed_coef_q <= shadow_coef_q;
      end
      if (bank_mask[AG_GRP_LEVEL]) begin
        committed_level_q <= shadow_level_q;
      end
      if (bank_mask[AG_GRP_LOOP]) begin
        committed_loop_gain_q <= shadow_loop_gain_q;
      end
      if (bank_mask[AG_GRP_ADAPT]) begin
        committed_adapt_q <= shadow_adapt_q;
      end
    end
  end

  // OUTPUTS
  assign bank_shadow_coef      = shadow_coef_q;
  assign bank_shadow_level     = shadow_level_q;
  assign bank_shadow_loop_gain = shadow_loop_gain_q;
  assign bank_shadow_adapt     = shadow_adapt_q;
  assign regs_coef             = committed_coef_q;
  assign regs_level            = committed_level_q;
  assign regs_loop_gain        = committed_loop_gain_q;
  assign regs_adapt            = committed_adapt_q;

endmodule
