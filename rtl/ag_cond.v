// Sample conditioning: capture, DC removal, DSV asymmetry and defect detection.
module ag_cond (
    clk,
    rst_n,
    regs_enable,
    cond_in_valid,
    adc_data,
    regs_marker_req,
    regs_loop_gain,
    regs_commit_mask,
    regs_defect_level,
    regs_defect_time,
    cond_take,
    cond_marker_take,
    cond_valid_s3,
    cond_word_s3,
    cond_defect_s3,
    cond_marker_s3,
    cond_defect
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_in_valid;
  input wire [AG_WORD_W-1:0] adc_data;
  input wire regs_marker_req;
  input wire [AG_LOOP_GAIN_W-1:0] regs_loop_gain;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  input wire [15:0] regs_defect_level;
  input wire [31:0] regs_defect_time;
  output wire cond_take;
  output wire cond_marker_take;
  output wire cond_valid_s3;
  output wire [AG_CWORD_W-1:0] cond_word_s3;
  output wire cond_defect_s3;
  output wire cond_marker_s3;
  output wire cond_defect;

  localparam integer FLAG_N = 3;
  localparam [AG_GAIN_W-1:0] DC_GAIN_RESET = AG_LOOP_GAIN_RESET[AG_LG_DC+:AG_GAIN_W];
  localparam [AG_GAIN_W-1:0] ASYM_GAIN_RESET = AG_LOOP_GAIN_RESET[AG_LG_ASYM+:AG_GAIN_W];

  // CAPTURE
  wire                  cond_valid_s0;
  wire                  cond_marker_s0;
  wire [ AG_WORD_W-1:0] cond_word_s0;

  // LOOP GAINS
  reg  [ AG_GAIN_W-1:0] cond_dc_gain_q;
  reg  [ AG_GAIN_W-1:0] cond_asym_gain_q;
  wire                  cond_dc_gain_load;
  wire                  cond_asym_gain_load;

  // FREEZE
  wire [    FLAG_N-1:0] cond_flags;
  reg                   cond_dc_freeze_s0;
  wire                  cond_asym_freeze_s1;

  // DATA AND SIDEBAND PIPELINE
  wire [AG_CWORD_W-1:0] cond_dc_word_s1;
  wire [AG_CWORD_W-1:0] cond_asym_word_s2;
  reg  [           3:1] cond_valid_q;
  reg  [           3:1] cond_marker_q;
  reg  [AG_CWORD_W-1:0] cond_word_q;

  ag_cond_capture u_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_enable     (regs_enable),
      .cond_in_valid   (cond_in_valid),
      .adc_data        (adc_data),
      .regs_marker_req (regs_marker_req),
      .cond_take       (cond_take),
      .cond_marker_take(cond_marker_take),
      .cond_valid_s0   (cond_valid_s0),
      .cond_marker_s0  (cond_marker_s0),
      .cond_word_s0    (cond_word_s0)
  );

  // LOOP GAINS
  // The DC gain loads as the marked word is captured and the asymmetry gain
  // one stage later, so the update made at the marked word uses the new
  // gain in both loops and the word ahead of it keeps the old one.
  assign cond_dc_gain_load = !regs_enable || (cond_marker_take && regs_commit_mask[AG_GRP_LOOP]);
  assign cond_asym_gain_load = !regs_enable ||
      (cond_valid_s0 && cond_marker_s0 && regs_commit_mask[AG_GRP_LOOP]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_dc_gain_q <= DC_GAIN_RESET;
    end else if (cond_dc_gain_load) begin
      cond_dc_gain_q <= regs_loop_gain[AG_LG_DC+:AG_GAIN_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_asym_gain_q <= ASYM_GAIN_RESET;
    end else if (cond_asym_gain_load) begin
      cond_asym_gain_q <= regs_loop_gain[AG_LG_ASYM+:AG_GAIN_W];
    end
  end

  // FREEZE SELECT
  // A flag is known once its word reaches stage 3. The DC stage uses the
  // flag of the word three places earlier in the run and the asymmetry stage
  // the word two places earlier. The valid bits of the stages in between say
  // which entry of the flag history that is, so gaps do not change the result.
  always @* begin
    case ({
      cond_valid_q[1], cond_valid_q[2]
    })
      2'b11:   cond_dc_freeze_s0 = cond_flags[0];
      2'b00:   cond_dc_freeze_s0 = cond_flags[2];
      default: cond_dc_freeze_s0 = cond_flags[1];
    endcase
  end

  assign cond_asym_freeze_s1 = cond_valid_q[2] ? cond_flags[0] : cond_flags[1];

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin : g_lane
      ag_cond_dc u_dc (
          .clk           (clk),
          .rst_n         (rst_n),
          .regs_enable   (regs_enable),
          .cond_valid_s0 (cond_valid_s0),
          .cond_sample_s0(cond_word_s0[lane*AG_SW+:AG_SW]),
          .cond_freeze_s0(cond_dc_freeze_s0),
          .cond_gain     (cond_dc_gain_q),
          .cond_dc_s1    (cond_dc_word_s1[lane*AG_CW+:AG_CW])
      );

      ag_cond_asym u_asym (
          .clk           (clk),
          .rst_n         (rst_n),
          .regs_enable   (regs_enable),
          .cond_valid_s1 (cond_valid_q[1]),
          .cond_dc_s1    (cond_dc_word_s1[lane*AG_CW+:AG_CW]),
          .cond_freeze_s1(cond_asym_freeze_s1),
          .cond_gain     (cond_asym_gain_q),
          .cond_asym_s2  (cond_asym_word_s2[lane*AG_CW+:AG_CW])
      );
    end
  endgenerate

  // DEFECT DETECTOR
  ag_cond_defect u_defect (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_enable      (regs_enable),
      .regs_defect_level(regs_defect_level),
      .regs_defect_time (regs_defect_time),
      .cond_valid_s2    (cond_valid_q[2]),
      .cond_word_s2     (cond_asym_word_s2),
      .cond_flags       (cond_flags)
  );

  // SIDEBAND PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_valid_q  <= 3'b0;
      cond_marker_q <= 3'b0;
    end else if (!regs_enable) begin
      cond_valid_q  <= 3'b0;
      cond_marker_q <= 3'b0;
    end else begin
      cond_valid_q  <= {cond_valid_q[2:1], cond_valid_s0};
      cond_marker_q <= {cond_marker_q[2:1], cond_valid_s0 & cond_marker_s0};
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_word_q <= {AG_CWORD_W{1'b0}};
    end else if (cond_valid_q[2]) begin
      cond_word_q <= cond_asym_word_s2;
    end
  end

  // The register is cleared one edge after regs_enable falls, so the enable
  // masks the word moved in at the disabling edge.
  assign cond_valid_s3  = cond_valid_q[3] & regs_enable;
  assign cond_marker_s3 = cond_marker_q[3] & regs_enable;
  assign cond_word_s3   = cond_word_q;
  assign cond_defect_s3 = cond_flags[0];
  assign cond_defect    = cond_flags[0] & regs_enable;

endmodule
