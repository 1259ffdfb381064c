module ag_interp_chk #(
    parameter int FRAC_W  = 14,
    parameter int COUNT_W = 3,
    parameter int HELD_W  = 3,
    parameter int WORD_W  = 28
) (
    input logic               clk,
    input logic               rst_n,
    input logic               regs_enable,
    input logic               interp_step,
    input logic [ FRAC_W+1:0] interp_phase,
    input logic [ FRAC_W+1:0] interp_spacing,
    input logic [COUNT_W-1:0] interp_count,
    input logic               interp_valid_s0,
    input logic [COUNT_W-1:0] interp_count_s0,
    input logic               interp_valid_s1,
    input logic [COUNT_W-1:0] interp_count_s1,
    input logic               interp_valid_s2,
    input logic [COUNT_W-1:0] interp_count_s2,
    input logic [ HELD_W-1:0] interp_held,
    input logic               interp_valid,
    input logic [ WORD_W-1:0] interp_word
);

  localparam int WIDE_W = FRAC_W + 6;
  localparam logic [WIDE_W-1:0] ONE = WIDE_W'(1) << FRAC_W;
  localparam logic [WIDE_W-1:0] FOUR = WIDE_W'(4) << FRAC_W;
  localparam logic [WIDE_W-1:0] EIGHT = WIDE_W'(8) << FRAC_W;

  // NCO STEP
  logic stepping;
  logic [WIDE_W-1:0] last_position;
  logic [WIDE_W-1:0] beyond_position;
  logic [WIDE_W-1:0] wrapped_position;

  assign stepping = regs_enable && interp_step;
  assign last_position = WIDE_W'(interp_phase) +
      WIDE_W'(interp_count - 1) * WIDE_W'(interp_spacing);
  assign beyond_position = last_position + WIDE_W'(interp_spacing);
  assign wrapped_position = beyond_position - FOUR;

  // Last position of the previous step of this run, and whether there was one
  logic previous_valid;
  logic [WIDE_W-1:0] previous_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
      previous_last  <= '0;
    end else if (!regs_enable) begin
      previous_valid <= 1'b0;
      previous_last  <= '0;
    end else if (interp_step) begin
      previous_valid <= 1'b1;
      previous_last  <= last_position;
    end
  end

  // BALANCE
  // Positions produced minus samples out, counted up to the current outputs
  // of the NCO and the regrouper.
  logic signed [7:0] balance_q;
  logic signed [7:0] balance;
  logic [7:0] in_flight;

  function automatic logic signed [7:0] stage_count(logic valid, logic [COUNT_W-1:0] count);
    return valid ? 8'(count) : 8'sd0;
  endfunction

  assign balance = balance_q + stage_count(
      interp_valid_s0, interp_count_s0
  ) - (interp_valid ? 8'sd4 : 8'sd0);
  assign in_flight = 8'(interp_held) + stage_count(
      interp_valid_s0, interp_count_s0
  ) + stage_count(
      interp_valid_s1, interp_count_s1
  ) + stage_count(
      interp_valid_s2, interp_count_s2
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else if (!regs_enable) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance;
    end
  end

  // PROPERTIES
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      stepping |-> (interp_count >= 1 && interp_count <= 4));

  a_count_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s0 |-> (interp_count_s0 >= 1 && interp_count_s0 <= 4));

  a_spacing_min :
  assert property (@(posedge clk) disable iff (!rst_n) stepping |-> interp_spacing >= ONE);

  // Every candidate below 4.0 is taken, and the next start lies in [0, 4.0).
  a_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      stepping |-> (last_position < FOUR && beyond_position >= FOUR && beyond_position < EIGHT));

  a_phase_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stepping && previous_valid) |->
      (WIDE_W'(interp_phase) + FOUR >= previous_last + ONE));

  a_phase_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      stepping |=> (!regs_enable || WIDE_W'(interp_phase) == $past(
      wrapped_position
  )));

  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) interp_held <= 3);

  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n) balance == signed'(in_flight));

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_enable |=> (!interp_valid && interp_word == '0 && interp_held == '0 &&
      !interp_valid_s0 && !interp_valid_s1 && !interp_valid_s2 && interp_phase == '0));

  a_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_enable && !interp_valid_s2) |=> !interp_valid);

  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable |=> (interp_valid || $stable(
      interp_word
  )));

  // COVER
  c_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) stepping && wrapped_position == '0);

  c_four_held_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && interp_count_s2 == 4 && interp_held == 1);

  c_four_held_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && interp_count_s2 == 4 && interp_held == 2);

  c_four_held_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && interp_count_s2 == 4 && interp_held == 3);

  // TEST PLAN COVER POINTS
  logic               count_seen_q;
  logic [COUNT_W-1:0] count_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_seen_q <= 1'b0;
      count_last_q <= '0;
    end else if (!regs_enable) begin
      count_seen_q <= 1'b0;
    end else if (interp_valid_s2) begin
      count_seen_q <= 1'b1;
      count_last_q <= interp_count_s2;
    end
  end

  va_count_down_fill_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 < count_last_q && interp_held == 0);

  va_count_down_fill_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 < count_last_q && interp_held == 1);

  va_count_down_fill_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 < count_last_q && interp_held == 2);

  va_count_down_fill_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 < count_last_q && interp_held == 3);

  va_count_up_fill_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 > count_last_q && interp_held == 0);

  va_count_up_fill_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 > count_last_q && interp_held == 1);

  va_count_up_fill_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 > count_last_q && interp_held == 2);

  va_count_up_fill_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 > count_last_q && interp_held == 3);

  va_four_after_fewer :
  cover property (@(posedge clk) disable iff (!rst_n)
      interp_valid_s2 && count_seen_q && interp_count_s2 == 4 && count_last_q < 4);

endmodule
