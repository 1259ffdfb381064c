// Radix-16 Viterbi detector for the 10-state 2T-constrained trellis.
module ag_vit (
    clk,
    rst_n,
    vit_enable,
    eq_valid_s4,
    eq_word_s4,
    eq_defect_s4,
    eq_marker_s4,
    lvl_levels,
    vit_valid,
    vit_bits,
    vit_defect,
    vit_marker,
    vit_repair
);

  `include "ag_defs.vh"

  localparam integer PAIR_METRIC_W = 8;  // two saturated seven-bit step metrics
  localparam integer NPAIR_METRIC = 52;  // two steps times 26 six-bit windows
  // Candidates of one state differ by at most three times the largest
  // four-step metric (1524), which a 12-bit modulo difference still orders.
  localparam integer METRIC_W = 12;
  localparam integer SURVIVOR_W = 48;
  localparam integer STATE_W = 4;
  localparam integer DEPTH = SURVIVOR_W / STATE_W - 1;  // words between entry and exit
  localparam integer COUNT_W = 4;
  localparam integer FLAG_W = 2;

  input wire clk;
  input wire rst_n;
  input wire vit_enable;
  input wire eq_valid_s4;
  input wire [AG_YWORD_W-1:0] eq_word_s4;
  input wire eq_defect_s4;
  input wire eq_marker_s4;
  input wire [AG_LVL_BUS_W-1:0] lvl_levels;
  output wire vit_valid;
  output wire [AG_NLANE-1:0] vit_bits;
  output wire vit_defect;
  output wire vit_marker;
  output wire vit_repair;

  // VALID AND FLAG PIPELINE
  reg [2:1] vit_valid_q;
  reg [FLAG_W-1:0] vit_flags_s1;
  reg [FLAG_W-1:0] vit_flags_s2;
  reg [FLAG_W-1:0] vit_history_q[0:DEPTH];  // entry 0 is the newest word
  reg [COUNT_W-1:0] vit_count_q;  // words of the run, saturating at DEPTH
  reg vit_column_valid_q;

  wire vit_valid_s1 = vit_valid_q[1];
  wire vit_valid_s2 = vit_valid_q[2];
  wire vit_full_s2 = (vit_count_q == DEPTH[COUNT_W-1:0]);

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_valid_q        <= 2'b00;
      vit_flags_s1       <= {FLAG_W{1'b0}};
      vit_flags_s2       <= {FLAG_W{1'b0}};
      vit_count_q        <= {COUNT_W{1'b0}};
      vit_column_valid_q <= 1'b0;
      for (entry = 0; entry <= DEPTH; entry = entry + 1) begin
        vit_history_q[entry] <= {FLAG_W{1'b0}};
      end
    end else if (!vit_enable) begin
      vit_valid_q        <= 2'b00;
      vit_flags_s1       <= {FLAG_W{1'b0}};
      vit_flags_s2       <= {FLAG_W{1'b0}};
      vit_count_q        <= {COUNT_W{1'b0}};
      vit_column_valid_q <= 1'b0;
      for (entry = 0; entry <= DEPTH; entry = entry + 1) begin
        vit_history_q[entry] <= {FLAG_W{1'b0}};
      end
    end else begin
      vit_valid_q        <= {vit_valid_q[1], eq_valid_s4};
      vit_flags_s1       <= {eq_marker_s4, eq_defect_s4};
      vit_flags_s2       <= vit_flags_s1;
      vit_column_valid_q <= vit_valid_s2 & vit_full_s2;
      if (vit_valid_s2) begin
        if (!vit_full_s2) vit_count_q <= vit_count_q + 1'b1;
        vit_history_q[0] <= vit_flags_s2;
        for (entry = 1; entry <= DEPTH; entry = entry + 1) begin
          vit_history_q[entry] <= vit_history_q[entry-1];
        end
      end
    end
  end

  // BRANCH METRICS
  wire [NPAIR_METRIC*PAIR_METRIC_W-1:0] vit_pair_metric_s2;

  ag_vit_bmu u_bmu (
      .clk               (clk),
      .eq_valid_s4       (eq_valid_s4),
      .eq_word_s4        (eq_word_s4),
      .lvl_levels        (lvl_levels),
      .vit_valid_s1      (vit_valid_s1),
      .vit_pair_metric_s2(vit_pair_metric_s2)
  );

  // ADD-COMPARE-SELECT AND SURVIVORS
  wire [AG_NSTATE*METRIC_W-1:0] vit_metric_s3;
  wire [ AG_NSTATE*STATE_W-1:0] vit_column_s14;

  ag_vit_acs #(
      .PAIR_METRIC_W(PAIR_METRIC_W),
      .METRIC_W     (METRIC_W),
      .SURVIVOR_W   (SURVIVOR_W)
  ) u_acs (
      .clk               (clk),
      .vit_enable        (vit_enable),
      .vit_valid_s2      (vit_valid_s2),
      .vit_pair_metric_s2(vit_pair_metric_s2),
      .vit_metric_s3     (vit_metric_s3),
      .vit_column_s3     (vit_column_s14)
  );

  // BEST STATE
  wire               vit_raw_valid_s16;
  wire [STATE_W-1:0] vit_raw_s16;
  wire               vit_defect_s16;
  wire               vit_marker_s16;

  ag_vit_best #(
      .METRIC_W(METRIC_W)
  ) u_best (
      .clk                 (clk),
      .rst_n               (rst_n),
      .vit_enable          (vit_enable),
      .vit_column_valid_s14(vit_column_valid_q),
      .vit_metric_s3       (vit_metric_s3),
      .vit_column_s14      (vit_column_s14),
      .vit_defect_s14      (vit_history_q[DEPTH][0]),
      .vit_marker_s14      (vit_history_q[DEPTH][1]),
      .vit_raw_valid_s16   (vit_raw_valid_s16),
      .vit_raw_s16         (vit_raw_s16),
      .vit_defect_s16      (vit_defect_s16),
      .vit_marker_s16      (vit_marker_s16)
  );

  // RUN-LENGTH GUARD
  ag_vit_guard u_guard (
      .clk              (clk),
      .rst_n            (rst_n),
      .vit_enable       (vit_enable),
      .vit_raw_valid_s16(vit_raw_valid_s16),
      .vit_raw_s16      (vit_raw_s16),
      .vit_defect_s16   (vit_defect_s16),
      .vit_marker_s16   (vit_marker_s16),
      .vit_valid        (vit_valid),
      .vit_bits         (vit_bits),
      .vit_defect       (vit_defect),
      .vit_marker       (vit_marker),
      .vit_repair       (vit_repair)
  );

endmodule
