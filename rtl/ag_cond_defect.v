// Envelope defect and blank detector with hysteresis and hold-off.
module ag_cond_defect (
    clk,
    rst_n,
    regs_enable,
    regs_defect_level,
    regs_defect_time,
    cond_valid_s2,
    cond_word_s2,
    cond_flags
);

  `include "ag_defs.vh"

  localparam integer FLAG_N = 3;  // flags of the latest three words, newest in bit 0
  localparam integer LEVEL_W = 8;
  localparam integer TIME_W = 16;
  localparam integer ENV_W = AG_CW + 1;
  localparam [AG_CW-1:0] PEAK_START = {1'b0, {(AG_CW - 1) {1'b1}}};
  localparam [AG_CW-1:0] BOTTOM_START = {1'b1, {(AG_CW - 1) {1'b0}}};
  localparam signed [ENV_W-1:0] ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [15:0] regs_defect_level;
  input wire [31:0] regs_defect_time;
  input wire cond_valid_s2;
  input wire [AG_CWORD_W-1:0] cond_word_s2;
  output wire [FLAG_N-1:0] cond_flags;

  // REGISTER FIELDS
  wire        [LEVEL_W-1:0] cond_enter_level;
  wire        [LEVEL_W-1:0] cond_leave_level;
  wire        [ TIME_W-1:0] cond_enter_time;
  wire        [ TIME_W-1:0] cond_holdoff_time;

  // HOLDS AND ENVELOPE
  reg signed  [  AG_CW-1:0] cond_peak_q;
  reg signed  [  AG_CW-1:0] cond_bottom_q;
  wire signed [  AG_CW-1:0] cond_y0_s2;
  wire signed [  AG_CW-1:0] cond_y1_s2;
  wire signed [  AG_CW-1:0] cond_y2_s2;
  wire signed [  AG_CW-1:0] cond_y3_s2;
  wire signed [  AG_CW-1:0] cond_max01_s2;
  wire signed [  AG_CW-1:0] cond_max23_s2;
  wire signed [  AG_CW-1:0] cond_min01_s2;
  wire signed [  AG_CW-1:0] cond_min23_s2;
  wire signed [  AG_CW-1:0] cond_word_max_s2;
  wire signed [  AG_CW-1:0] cond_word_min_s2;
  wire signed [  ENV_W-1:0] cond_peak_decay;
  wire signed [  ENV_W-1:0] cond_bottom_decay;
  wire        [  AG_CW-1:0] cond_peak_next;
  wire        [  AG_CW-1:0] cond_bottom_next;
  wire signed [  ENV_W-1:0] cond_word_max_ext_s2;
  wire signed [  ENV_W-1:0] cond_word_min_ext_s2;
  wire        [  AG_CW-1:0] cond_envelope;  // peak never below bottom

  // HYSTERESIS
  reg                       cond_below_q;
  reg                       cond_above_q;
  reg         [ TIME_W-1:0] cond_count_q;
  reg         [ FLAG_N-1:0] cond_flags_q;
  wire                      cond_state;
  wire        [   TIME_W:0] cond_count_inc;
  reg         [ TIME_W-1:0] cond_count_next;
  reg                       cond_state_next;

  assign cond_enter_level = regs_defect_level[LEVEL_W-1:0];
  assign cond_leave_level = regs_defect_level[2*LEVEL_W-1:LEVEL_W];
  assign cond_enter_time = regs_defect_time[TIME_W-1:0];
  assign cond_holdoff_time = regs_defect_time[2*TIME_W-1:TIME_W];

  // WORD MAXIMUM AND MINIMUM
  assign cond_y0_s2 = cond_word_s2[0*AG_CW+:AG_CW];
  assign cond_y1_s2 = cond_word_s2[1*AG_CW+:AG_CW];
  assign cond_y2_s2 = cond_word_s2[2*AG_CW+:AG_CW];
  assign cond_y3_s2 = cond_word_s2[3*AG_CW+:AG_CW];

  assign cond_max01_s2 = (cond_y0_s2 > cond_y1_s2) ? cond_y0_s2 : cond_y1_s2;
  assign cond_max23_s2 = (cond_y2_s2 > cond_y3_s2) ? cond_y2_s2 : cond_y3_s2;
  assign cond_min01_s2 = (cond_y0_s2 < cond_y1_s2) ? cond_y0_s2 : cond_y1_s2;
  assign cond_min23_s2 = (cond_y2_s2 < cond_y3_s2) ? cond_y2_s2 : cond_y3_s2;
  assign cond_word_max_s2 = (cond_max01_s2 > cond_max23_s2) ? cond_max01_s2 : cond_max23_s2;
  assign cond_word_min_s2 = (cond_min01_s2 < cond_min23_s2) ? cond_min01_s2 : cond_min23_s2;

  // PEAK AND BOTTOM HOLD, ONE CODE DECAY PER WORD
  assign cond_peak_decay = cond_peak_q - ONE;
  assign cond_bottom_decay = cond_bottom_q + ONE;
  assign cond_word_max_ext_s2 = {cond_word_max_s2[AG_CW-1], cond_word_max_s2};
  assign cond_word_min_ext_s2 = {cond_word_min_s2[AG_CW-1], cond_word_min_s2};
  assign cond_peak_next = (cond_word_max_ext_s2 > cond_peak_decay) ?
      cond_word_max_s2 : cond_peak_decay[AG_CW-1:0];
  assign cond_bottom_next = (cond_word_min_ext_s2 < cond_bottom_decay) ?
      cond_word_min_s2 : cond_bottom_decay[AG_CW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_peak_q   <= PEAK_START;
      cond_bottom_q <= BOTTOM_START;
    end else if (!regs_enable) begin
      cond_peak_q   <= PEAK_START;
      cond_bottom_q <= BOTTOM_START;
    end else if (cond_valid_s2) begin
      cond_peak_q   <= cond_peak_next;
      cond_bottom_q <= cond_bottom_next;
    end
  end

  // ENVELOPE COMPARISON, ONE WORD BEHIND THE HOLDS
  assign cond_envelope = cond_peak_q - cond_bottom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_below_q <= 1'b0;
      cond_above_q <= 1'b0;
    end else if (!regs_enable) begin
      cond_below_q <= 1'b0;
      cond_above_q <= 1'b0;
    end else if (cond_valid_s2) begin
      cond_below_q <= cond_envelope < cond_enter_level;
      cond_above_q <= cond_envelope > cond_leave_level;
    end
  end

  // DEFECT STATE, TWO WORDS BEHIND THE HOLDS
  assign cond_state = cond_flags_q[0];
  assign cond_count_inc = {1'b0, cond_count_q} + 1'b1;

  always @* begin
    cond_state_next = cond_state;
    cond_count_next = {TIME_W{1'b0}};
    if (!cond_state) begin
      if (cond_below_q) begin
        if (cond_count_inc >= {1'b0, cond_enter_time}) begin
          cond_state_next = 1'b1;
        end else begin
          cond_count_next = cond_count_inc[TIME_W-1:0];
        end
      end
    end else begin
      if (cond_above_q) begin
        if (cond_count_inc >= {1'b0, cond_holdoff_time}) begin
          cond_state_next = 1'b0;
        end else begin
          cond_count_next = cond_count_inc[TIME_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_count_q <= {TIME_W{1'b0}};
      cond_flags_q <= {FLAG_N{1'b0}};
    end else if (!regs_enable) begin
      cond_count_q <= {TIME_W{1'b0}};
      cond_flags_q <= {FLAG_N{1'b0}};
    end else if (cond_valid_s2) begin
      cond_count_q <= cond_count_next;
      cond_flags_q <= {cond_flags_q[FLAG_N-2:0], cond_state_next};
    end
  end

  assign cond_flags = cond_flags_q;

endmodule
