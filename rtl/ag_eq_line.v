// Word lines and bundle FIFO shared by the filter, the coefficient loop and the level loop.
module ag_eq_line (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_word_s3,
    eq_stage_valid,
    eq_valid_s4,
    eq_word_s4,
    tr_phase_lock,
    vit_valid,
    vit_bits,
    vit_defect,
    lvl_pair_s1,
    eq_pair,
    eq_window_s1,
    eq_window_g0,
    eq_y_e0,
    eq_lock_e0,
    eq_fifo_head,
    eq_lvl_word,
    eq_lvl_lock,
    eq_lvl_bundle
);

  `include "ag_defs.vh"

  // Bundle m is paired when word m + PAIR_WORDS is at the input, so that its
  // gradient is ready one word ahead of word m + AG_D_LMS.
  localparam integer PAIR_WORDS = AG_D_LMS - 3;
  localparam integer COUNT_W = 5;
  localparam integer XLINE_N = PAIR_WORDS + 4;  // gradient window of words m-3 to m, one word later
  localparam integer YLINE_N = PAIR_WORDS;  // also covers the AG_D_LVL words of the level loop
  localparam integer STAGE_N = AG_LAT_EQ;
  localparam integer FIR_N = AG_NTAP - 1 + AG_NLANE;  // x[4n-10] to x[4n+3]
  localparam integer FIR_W = FIR_N * AG_CW;
  localparam integer FIR_WORDS = (FIR_N + AG_NLANE - 1) / AG_NLANE;
  localparam integer WINDOW_W = 4 * AG_CWORD_W;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire [AG_CWORD_W-1:0] cond_word_s3;
  input wire [STAGE_N-1:0] eq_stage_valid;  // words between the input and eq_word_s4
  input wire eq_valid_s4;
  input wire [AG_YWORD_W-1:0] eq_word_s4;
  input wire tr_phase_lock;  // phase lock after the word on eq_word_s4
  input wire vit_valid;
  input wire [AG_NLANE-1:0] vit_bits;
  input wire vit_defect;
  input wire lvl_pair_s1;  // level loop takes the bundle at eq_lvl_bundle
  output wire eq_pair;  // coefficient loop takes the bundle at eq_fifo_head
  output wire [FIR_W-1:0] eq_window_s1;
  output wire [WINDOW_W-1:0] eq_window_g0;
  output wire [AG_YWORD_W-1:0] eq_y_e0;
  output wire eq_lock_e0;
  output wire [AG_BUNDLE_W-1:0] eq_fifo_head;
  output wire [AG_YWORD_W-1:0] eq_lvl_word;
  output wire eq_lvl_lock;
  output wire [AG_BUNDLE_W-1:0] eq_lvl_bundle;

  reg     [           COUNT_W-1:0] eq_run_words_q;
  wire                             eq_advance;
  wire                             eq_fifo_push;
  reg     [XLINE_N*AG_CWORD_W-1:0] eq_xline_q;  // newest word in the low bits
  reg     [YLINE_N*AG_YWORD_W-1:0] eq_yline_q;
  reg     [           YLINE_N-1:0] eq_lock_line_q;
  reg     [                   2:0] eq_in_flight;
  reg     [                   2:0] eq_lvl_in_flight;
  reg     [        AG_YWORD_W-1:0] eq_y_read;
  reg                              eq_lock_read;
  reg     [        AG_YWORD_W-1:0] eq_lvl_read;
  reg                              eq_lvl_lock_read;

  integer                          stage;
  integer                          lvl_stage;
  integer                          position;
  integer                          lvl_position;

  assign eq_advance = regs_enable & cond_valid_s3;

  // RUN WORD COUNT, saturating once the conditioned line is full
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_run_words_q <= {COUNT_W{1'b0}};
    end else if (!regs_enable) begin
      eq_run_words_q <= {COUNT_W{1'b0}};
    end else if (eq_advance && eq_run_words_q != XLINE_N[COUNT_W-1:0]) begin
      eq_run_words_q <= eq_run_words_q + 1'b1;
    end
  end

  assign eq_pair = eq_advance & (eq_run_words_q >= PAIR_WORDS[COUNT_W-1:0]);

  // BUNDLE FIFO
  // The level loop reads each bundle a few words before the coefficient loop,
  // so it takes the leading read port and the coefficient loop frees entries.
  assign eq_fifo_push = regs_enable & vit_valid;

  ag_bundle_fifo #(
      .WIDTH (AG_BUNDLE_W),
      .ADDR_W(AG_BUNDLE_FIFO_AW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!regs_enable),
      .push     (eq_fifo_push),
      .push_data({vit_defect, vit_bits}),
      .lead_pop (lvl_pair_s1),
      .lead_data(eq_lvl_bundle),
      .pop      (eq_pair),
      .head_data(eq_fifo_head)
  );

  // CONDITIONED LINE
  // Entries not yet written in this run stand for the zero samples before
  // the run, so every window below is masked by the run word count.
  always @(posedge clk) begin
    if (cond_valid_s3) begin
      eq_xline_q <= {eq_xline_q[(XLINE_N-1)*AG_CWORD_W-1:0], cond_word_s3};
    end
  end

  // The filter reads the word it has just shifted in and the samples before
  // it one cycle after the input, which is its stage 1.
  genvar g_sample;
  generate
    for (g_sample = 0; g_sample < FIR_N; g_sample = g_sample + 1) begin : g_fir_window
      localparam integer POSITION = g_sample + FIR_WORDS * AG_NLANE - FIR_N;
      localparam integer ENTRY = FIR_WORDS - 1 - POSITION / AG_NLANE;
      localparam integer LANE = POSITION % AG_NLANE;

      assign eq_window_s1[g_sample*AG_CW+:AG_CW] = (eq_run_words_q > ENTRY[COUNT_W-1:0]) ?
          eq_xline_q[(ENTRY*AG_NLANE+LANE)*AG_CW+:AG_CW] : {AG_CW{1'b0}};
    end
  endgenerate

  // One word after pairing the line has moved by exactly one word, so words
  // m-3 to m sit at fixed positions.
  genvar g_slot;
  generate
    for (g_slot = 0; g_slot < 4; g_slot = g_slot + 1) begin : g_grad_window
      localparam integer SLOT_ENTRY = PAIR_WORDS + g_slot;

      assign eq_window_g0[(3-g_slot)*AG_CWORD_W+:AG_CWORD_W] =
          (eq_run_words_q > SLOT_ENTRY[COUNT_W-1:0]) ?
          eq_xline_q[SLOT_ENTRY*AG_CWORD_W+:AG_CWORD_W] : {AG_CWORD_W{1'b0}};
    end
  endgenerate

  // EQUALIZED LINE
  always @(posedge clk) begin
    if (eq_valid_s4) begin
      eq_yline_q <= {eq_yline_q[(YLINE_N-1)*AG_YWORD_W-1:0], eq_word_s4};
    end
  end

  // The lock flag of ag_tr loads four edges after its word leaves
  // cond_word_s3, in both variants, which is exactly when the word reaches
  // eq_word_s4. Each word takes its own flag from there.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_lock_line_q <= {YLINE_N{1'b0}};
    end else if (eq_valid_s4) begin
      eq_lock_line_q <= {eq_lock_line_q[YLINE_N-2:0], tr_phase_lock};
    end
  end

  // Words still inside the filter have not reached the line yet, so each read
  // position moves by their number. The coefficient loop reads word m with
  // word m + PAIR_WORDS at the input, the level loop with word m + AG_D_LVL
  // in stage 1.
  always @* begin
    eq_in_flight = 3'd0;
    for (stage = 0; stage < STAGE_N; stage = stage + 1) begin
      eq_in_flight = eq_in_flight + {2'b00, eq_stage_valid[stage]};
    end
  end

  always @* begin
    eq_lvl_in_flight = 3'd0;
    for (lvl_stage = 1; lvl_stage < STAGE_N; lvl_stage = lvl_stage + 1) begin
      eq_lvl_in_flight = eq_lvl_in_flight + {2'b00, eq_stage_valid[lvl_stage]};
    end
  end

  always @* begin
    eq_y_read = eq_yline_q[(YLINE_N-1)*AG_YWORD_W+:AG_YWORD_W];
    eq_lock_read = eq_lock_line_q[YLINE_N-1];
    for (position = 1; position <= STAGE_N; position = position + 1) begin
      if (eq_in_flight == position[2:0]) begin
        eq_y_read = eq_yline_q[(YLINE_N-1-position)*AG_YWORD_W+:AG_YWORD_W];
        eq_lock_read = eq_lock_line_q[YLINE_N-1-position];
      end
    end
  end

  always @* begin
    eq_lvl_read = eq_yline_q[(AG_D_LVL-1)*AG_YWORD_W+:AG_YWORD_W];
    eq_lvl_lock_read = eq_lock_line_q[AG_D_LVL-1];
    for (lvl_position = 1; lvl_position < STAGE_N; lvl_position = lvl_position + 1) begin
      if (eq_lvl_in_flight == lvl_position[2:0]) begin
        eq_lvl_read = eq_yline_q[(AG_D_LVL-1-lvl_position)*AG_YWORD_W+:AG_YWORD_W];
        eq_lvl_lock_read = eq_lock_line_q[AG_D_LVL-1-lvl_position];
      end
    end
  end

  assign eq_y_e0     = eq_y_read;
  assign eq_lock_e0  = eq_lock_read;
  assign eq_lvl_word = eq_lvl_read;
  assign eq_lvl_lock = eq_lvl_lock_read;

endmodule
