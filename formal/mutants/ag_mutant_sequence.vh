// The mutant differs from its unit in one reset value. The reset task is a BMC
// from a reset at step 0. Both copies start from a common state, except the
// registers that the changed value can reach, which start free. It shows equal
// outputs at every step, and equal state from the given number of edges after
// the reset. The run task shows by induction that equal state stays equal
// while rst_n is high. Every later reset starts from a state that the reset
// task covers, so the two tasks together cover every trace.
//
// The core reset clears CTRL.ENABLE, and the first APB write can be performed
// no earlier than the third clk edge after the core leaves reset (interface
// specification, Resets). The enable is therefore held low in reset and at the
// first edge after it. Every other input is free.
reg       mutant_started = 1'b0;
reg [2:0] mutant_edges_q;  // edges since the reset ended, saturating
wire      mutant_rst_n;
wire      mutant_enable;

always @(posedge clk) begin
  mutant_started <= 1'b1;
  if (!mutant_rst_n) begin
    mutant_edges_q <= 3'd0;
  end else if (mutant_edges_q != 3'd7) begin
    mutant_edges_q <= mutant_edges_q + 3'd1;
  end
end

// The units see the reset and the enable through these gates rather than
// through assumptions, so that the solver finds the two copies alike after
// the reset and need not prove each datapath equal through the constraints.
`ifdef AG_MUTANT_RUN
assign mutant_rst_n  = 1'b1;
assign mutant_enable = regs_enable;

`define AG_MUTANT_SAME(name) \
  if (!mutant_started) assume (u_gold.name == u_gate.name); \
  assert (u_gold.name == u_gate.name);
`define AG_MUTANT_AFTER(edges, name) `AG_MUTANT_SAME(name)
`else
assign mutant_rst_n  = mutant_started;
assign mutant_enable = regs_enable && mutant_rst_n && mutant_edges_q != 3'd0;

`define AG_MUTANT_SAME(name) \
  if (!mutant_started) assume (u_gold.name == u_gate.name); \
  else assert (u_gold.name == u_gate.name);
`define AG_MUTANT_AFTER(edges, name) \
  if (mutant_rst_n && mutant_edges_q >= edges) assert (u_gold.name == u_gate.name);
`endif
