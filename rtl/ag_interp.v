// Interpolator and regrouper that turn fixed-rate ADC words into channel-rate words.
module ag_interp (
    clk,
    rst_n,
    regs_enable,
    adc_data,
    regs_nco_max,
    tr_nco_step,
    tr_nco_corr,
    interp_valid,
    interp_word
);

  `include "ag_defs.vh"

  localparam integer WINDOW = 7;  // s(4c-1) to s(4c+5)
  localparam integer AHEAD = 2;  // samples of word c+1 in the window
  localparam integer POINT_W = 2 + AG_INTERP_PHASE_W;  // sample index and table phase

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [AG_WORD_W-1:0] adc_data;
  input wire [AG_NCO_W-1:0] regs_nco_max;
  input wire [AG_NCO_W-1:0] tr_nco_step;
  input wire [AG_NCO_W-1:0] tr_nco_corr;
  output wire interp_valid;
  output wire [AG_WORD_W-1:0] interp_word;

  // ADC WORDS
  // While disabled the stored words are zero, which gives s(i) = 0 before
  // the first word of a run.
  reg                 interp_captured_q;  // interp_ahead_q holds a word of the run
  reg [AG_WORD_W-1:0] interp_ahead_q;
  reg [AG_WORD_W-1:0] interp_current_q;
  reg [    AG_SW-1:0] interp_behind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_captured_q <= 1'b0;
      interp_ahead_q    <= {AG_WORD_W{1'b0}};
      interp_current_q  <= {AG_WORD_W{1'b0}};
      interp_behind_q   <= {AG_SW{1'b0}};
    end else if (!regs_enable) begin
      interp_captured_q <= 1'b0;
      interp_ahead_q    <= {AG_WORD_W{1'b0}};
      interp_current_q  <= {AG_WORD_W{1'b0}};
      interp_behind_q   <= {AG_SW{1'b0}};
    end else begin
      interp_captured_q <= 1'b1;
      interp_ahead_q    <= adc_data;
      interp_current_q  <= interp_ahead_q;
      interp_behind_q   <= interp_current_q[AG_WORD_W-1-:AG_SW];
    end
  end

  // NCO
  wire                         interp_valid_s0;
  wire [AG_INTERP_COUNT_W-1:0] interp_count_s0;
  wire [ AG_NLANE*POINT_W-1:0] interp_position_s0;

  ag_interp_nco u_nco (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_enable       (regs_enable),
      .interp_step       (interp_captured_q),
      .tr_nco_step       (tr_nco_step),
      .tr_nco_corr       (tr_nco_corr),
      .regs_nco_max      (regs_nco_max),
      .interp_valid_s0   (interp_valid_s0),
      .interp_count_s0   (interp_count_s0),
      .interp_position_s0(interp_position_s0)
  );

  // COUNT PIPELINE
  reg                         interp_valid_s1;
  reg                         interp_valid_s2;
  reg [AG_INTERP_COUNT_W-1:0] interp_count_s1;
  reg [AG_INTERP_COUNT_W-1:0] interp_count_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_valid_s1 <= 1'b0;
      interp_valid_s2 <= 1'b0;
      interp_count_s1 <= {AG_INTERP_COUNT_W{1'b0}};
      interp_count_s2 <= {AG_INTERP_COUNT_W{1'b0}};
    end else if (!regs_enable) begin
      interp_valid_s1 <= 1'b0;
      interp_valid_s2 <= 1'b0;
      interp_count_s1 <= {AG_INTERP_COUNT_W{1'b0}};
      interp_count_s2 <= {AG_INTERP_COUNT_W{1'b0}};
    end else begin
      interp_valid_s1 <= interp_valid_s0;
      interp_valid_s2 <= interp_valid_s1;
      interp_count_s1 <= interp_count_s0;
      interp_count_s2 <= interp_count_s1;
    end
  end

  // INTERPOLATORS
  // Between edges 0 and 1 of word c the ahead register holds word c+1 and the
  // behind register the last sample of word c-1.
  wire [WINDOW*AG_SW-1:0] interp_window_s0 = {
    interp_ahead_q[0+:AHEAD*AG_SW], interp_current_q, interp_behind_q
  };
  wire [AG_WORD_W-1:0] interp_sample_s2;

  genvar lane;
  generate
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin : g_lane
      ag_interp_lane u_lane (
          .clk               (clk),
          .interp_position_s0(interp_position_s0[lane*POINT_W+:POINT_W]),
          .interp_window_s0  (interp_window_s0),
          .interp_sample_s2  (interp_sample_s2[lane*AG_SW+:AG_SW])
      );
    end
  endgenerate

  // REGROUPER
  ag_interp_regroup u_regroup (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_enable     (regs_enable),
      .interp_valid_s2 (interp_valid_s2),
      .interp_count_s2 (interp_count_s2),
      .interp_sample_s2(interp_sample_s2),
      .interp_valid    (interp_valid),
      .interp_word     (interp_word)
  );

endmodule
