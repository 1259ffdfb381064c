module ag_interp_formal #(
    parameter int FRAC_W = 3,
    parameter int SEQ_W  = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              regs_enable,
    input logic              interp_step,
    input logic [FRAC_W+1:0] tr_nco_step,
    input logic [FRAC_W+1:0] tr_nco_corr,
    input logic [FRAC_W+1:0] regs_nco_max
);

  localparam int POS_W = FRAC_W + 2;
  localparam int COUNT_W = 3;
  localparam int HELD_W = 3;
  localparam int LANES = 4;
  localparam int WIDE_W = POS_W + 4;
  localparam logic [WIDE_W-1:0] ONE = WIDE_W'(1) << FRAC_W;
  localparam logic [WIDE_W-1:0] FOUR = WIDE_W'(4) << FRAC_W;
  localparam logic [WIDE_W-1:0] EIGHT = WIDE_W'(8) << FRAC_W;

  // START
  // The first cycle is in reset, so the base case starts from the reset
  // state. Every input stays free after it, reset included.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // NCO
  logic interp_valid_s0;
  logic [COUNT_W-1:0] interp_count_s0;
  logic [LANES*POS_W-1:0] interp_position_s0;

  ag_interp_nco #(
      .FRAC_W (FRAC_W),
      .PHASE_W(FRAC_W)
  ) u_nco (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_enable       (regs_enable),
      .interp_step       (interp_step),
      .tr_nco_step       (tr_nco_step),
      .tr_nco_corr       (tr_nco_corr),
      .regs_nco_max      (regs_nco_max),
      .interp_valid_s0   (interp_valid_s0),
      .interp_count_s0   (interp_count_s0),
      .interp_position_s0(interp_position_s0)
  );

  // SEQUENCE NUMBERS
  // Channel sample k of the run carries k modulo 16 in place of its value.
  logic [SEQ_W-1:0] seq_next_q;
  logic [LANES*SEQ_W-1:0] seq_s0;
  logic [LANES*SEQ_W-1:0] seq_s1;
  logic [LANES*SEQ_W-1:0] seq_s2;
  logic stepping;

  assign stepping = regs_enable && interp_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= '0;
    end else if (!regs_enable) begin
      seq_next_q <= '0;
    end else if (interp_step) begin
      seq_next_q <= seq_next_q + SEQ_W'(u_nco.interp_count);
    end
  end

  always_ff @(posedge clk) begin
    if (interp_step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        seq_s0[lane*SEQ_W+:SEQ_W] <= seq_next_q + SEQ_W'(lane);
      end
    end
    seq_s1 <= seq_s0;
    seq_s2 <= seq_s1;
  end

  // DELAY TO THE REGROUPER, as in ag_interp
  logic interp_valid_s1;
  logic interp_valid_s2;
  logic [COUNT_W-1:0] interp_count_s1;
  logic [COUNT_W-1:0] interp_count_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_valid_s1 <= 1'b0;
      interp_valid_s2 <= 1'b0;
      interp_count_s1 <= '0;
      interp_count_s2 <= '0;
    end else if (!regs_enable) begin
      interp_valid_s1 <= 1'b0;
      interp_valid_s2 <= 1'b0;
      interp_count_s1 <= '0;
      interp_count_s2 <= '0;
    end else begin
      interp_valid_s1 <= interp_valid_s0;
      interp_valid_s2 <= interp_valid_s1;
      interp_count_s1 <= interp_count_s0;
      interp_count_s2 <= interp_count_s1;
    end
  end

  // REGROUPER
  logic interp_valid;
  logic [LANES*SEQ_W-1:0] interp_word;

  ag_interp_regroup #(
      .SAMPLE_W(SEQ_W)
  ) u_regroup (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_enable     (regs_enable),
      .interp_valid_s2 (interp_valid_s2),
      .interp_count_s2 (interp_count_s2),
      .interp_sample_s2(seq_s2),
      .interp_valid    (interp_valid),
      .interp_word     (interp_word)
  );

  // REFERENCE STATE
  logic [WIDE_W-1:0] phase;
  logic [WIDE_W-1:0] spacing;
  logic [WIDE_W-1:0] last_position;
  logic [WIDE_W-1:0] beyond_position;
  logic [WIDE_W-1:0] latest_last_q;  // last position of the latest step
  logic latest_valid_q;
  logic [WIDE_W-1:0] wrapped_q;
  logic [SEQ_W-1:0] expected_q;  // first sample of the next output word
  logic signed [7:0] balance_q;
  logic signed [7:0] balance;
  logic [7:0] in_flight;
  logic [HELD_W-1:0] held;

  assign phase = WIDE_W'(u_nco.interp_phase_q);
  assign spacing = WIDE_W'(u_nco.interp_spacing);
  assign last_position = phase + WIDE_W'(u_nco.interp_count - 1) * spacing;
  assign beyond_position = last_position + spacing;
  assign held = u_regroup.interp_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_last_q  <= '0;
      latest_valid_q <= 1'b0;
      wrapped_q      <= '0;
      expected_q     <= '0;
      balance_q      <= '0;
    end else if (!regs_enable) begin
      latest_last_q  <= '0;
      latest_valid_q <= 1'b0;
      wrapped_q      <= '0;
      expected_q     <= '0;
      balance_q      <= '0;
    end else begin
      if (interp_step) begin
        latest_last_q  <= last_position;
        latest_valid_q <= 1'b1;
        wrapped_q      <= beyond_position - FOUR;
      end
      if (interp_valid) expected_q <= expected_q + SEQ_W'(LANES);
      balance_q <= balance;
    end
  end

  assign balance = balance_q + (interp_valid_s0 ? 8'(interp_count_s0) : 8'sd0) -
      (interp_valid ? 8'(LANES) : 8'sd0);
  assign in_flight = 8'(held) + (interp_valid_s0 ? 8'(interp_count_s0) : 8'd0) +
      (interp_valid_s1 ? 8'(interp_count_s1) : 8'd0) +
      (interp_valid_s2 ? 8'(interp_count_s2) : 8'd0);

  // Sequence number due next at each place, from the output back to the NCO
  logic [SEQ_W-1:0] due_held;
  logic [SEQ_W-1:0] due_s2;
  logic [SEQ_W-1:0] due_s1;
  logic [SEQ_W-1:0] due_s0;
  logic [SEQ_W-1:0] due_next;

  assign due_held = expected_q + (interp_valid ? SEQ_W'(LANES) : '0);
  assign due_s2   = due_held + SEQ_W'(held);
  assign due_s1   = due_s2 + (interp_valid_s2 ? SEQ_W'(interp_count_s2) : '0);
  assign due_s0   = due_s1 + (interp_valid_s1 ? SEQ_W'(interp_count_s1) : '0);
  assign due_next = due_s0 + (interp_valid_s0 ? SEQ_W'(interp_count_s0) : '0);

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      // one to four positions, and p in [0, 4.0) after the step
      if (stepping) begin
        assert (u_nco.interp_count >= 1 && u_nco.interp_count <= 4);
        assert (last_position < FOUR);
        assert (beyond_position >= FOUR && beyond_position < EIGHT);
      end
      if (interp_valid_s0) assert (phase == wrapped_q);

      // spacing at least 1.0, within a step and from one step to the next
      if (interp_valid_s0) begin
        for (int lane = 1; lane < LANES; lane++) begin
          if (lane < interp_count_s0) begin
            assert (WIDE_W'(interp_position_s0[lane*POS_W+:POS_W]) >=
                    WIDE_W'(interp_position_s0[(lane-1)*POS_W+:POS_W]) + ONE);
          end
        end
      end
      if (latest_valid_q) assert (phase + FOUR >= latest_last_q + ONE);

      // the regrouper holds at most three samples
      assert (held <= 3);

      // word n carries channel samples 4n to 4n+3 in order
      if (interp_valid) begin
        for (int lane = 0; lane < LANES; lane++) begin
          assert (interp_word[lane*SEQ_W+:SEQ_W] == expected_q + SEQ_W'(lane));
        end
      end

      // produced minus out equals held plus in flight
      assert (balance == signed'(in_flight));

      // Every sample on its way carries the number due at its place. These
      // make the sequence check inductive.
      for (int slot = 0; slot < 3; slot++) begin
        if (slot < held)
          assert (u_regroup.interp_store_q[slot*SEQ_W+:SEQ_W] == due_held + SEQ_W'(slot));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (interp_valid_s2) assert (seq_s2[lane*SEQ_W+:SEQ_W] == due_s2 + SEQ_W'(lane));
        if (interp_valid_s1) assert (seq_s1[lane*SEQ_W+:SEQ_W] == due_s1 + SEQ_W'(lane));
        if (interp_valid_s0) assert (seq_s0[lane*SEQ_W+:SEQ_W] == due_s0 + SEQ_W'(lane));
      end
      assert (seq_next_q == due_next);
    end
  end

  // COVER
  always_comb begin
    if (started && rst_n && regs_enable) begin
      cover (interp_valid_s2 && interp_count_s2 == 4 && held == 1);
      cover (interp_valid_s2 && interp_count_s2 == 4 && held == 2);
      cover (interp_valid_s2 && interp_count_s2 == 4 && held == 3);
      cover (stepping && beyond_position == FOUR && u_nco.interp_count == 3);
    end
  end

endmodule
