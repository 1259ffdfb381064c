// Run-length guard that removes 1T runs where the detector changes survivor.
module ag_vit_guard (
    clk,
    rst_n,
    vit_enable,
    vit_raw_valid_s16,
    vit_raw_s16,
    vit_defect_s16,
    vit_marker_s16,
    vit_valid,
    vit_bits,
    vit_defect,
    vit_marker,
    vit_repair
);

  `include "ag_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire vit_enable;
  input wire vit_raw_valid_s16;
  input wire [AG_NLANE-1:0] vit_raw_s16;
  input wire vit_defect_s16;
  input wire vit_marker_s16;
  output wire vit_valid;
  output wire [AG_NLANE-1:0] vit_bits;
  output wire vit_defect;
  output wire vit_marker;
  output wire vit_repair;

  // A raw bit that starts a new run is replaced by the previous output bit
  // when the raw stream leaves that run again after one bit.
  function automatic guarded(input reg previous, input reg current, input reg next);
    begin
      guarded = (current != previous && next != current) ? previous : current;
    end
  endfunction

  // GUARD STATE
  reg                 vit_primed_q;  // a bundle of this run is held
  reg                 vit_pending_q;  // raw last bit of the held bundle
  reg  [AG_NLANE-2:0] vit_held_q;  // decided first three bits of the held bundle
  reg                 vit_held_defect_q;
  reg                 vit_held_marker_q;
  reg                 vit_held_repair_q;

  // DECISIONS
  // The last bit of the held bundle needs the first raw bit of this one.
  wire                vit_last_s16 = guarded(vit_held_q[AG_NLANE-2], vit_pending_q, vit_raw_s16[0]);
  wire [AG_NLANE-2:0] vit_decided_s16;

  assign vit_decided_s16[0] = guarded(vit_last_s16, vit_raw_s16[0], vit_raw_s16[1]);
  assign vit_decided_s16[1] = guarded(vit_decided_s16[0], vit_raw_s16[1], vit_raw_s16[2]);
  assign vit_decided_s16[2] = guarded(vit_decided_s16[1], vit_raw_s16[2], vit_raw_s16[3]);

  // Only the two bits at the junction can flip, and never both.
  wire vit_repair_s16 = (vit_last_s16 != vit_pending_q) || (vit_decided_s16[0] != vit_raw_s16[0]);

  // OUTPUT REGISTERS
  reg vit_valid_q;
  reg [AG_NLANE-1:0] vit_bits_q;
  reg vit_defect_q;
  reg vit_marker_q;
  reg vit_repair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_primed_q      <= 1'b0;
      vit_pending_q     <= 1'b0;
      vit_held_q        <= {(AG_NLANE - 1) {1'b0}};
      vit_held_defect_q <= 1'b0;
      vit_held_marker_q <= 1'b0;
      vit_held_repair_q <= 1'b0;
      vit_valid_q       <= 1'b0;
      vit_bits_q        <= {AG_NLANE{1'b0}};
      vit_defect_q      <= 1'b0;
      vit_marker_q      <= 1'b0;
      vit_repair_q      <= 1'b0;
    end else if (!vit_enable) begin
      vit_primed_q      <= 1'b0;
      vit_pending_q     <= 1'b0;
      vit_held_q        <= {(AG_NLANE - 1) {1'b0}};
      vit_held_defect_q <= 1'b0;
      vit_held_marker_q <= 1'b0;
      vit_held_repair_q <= 1'b0;
      vit_valid_q       <= 1'b0;
      vit_bits_q        <= {AG_NLANE{1'b0}};
      vit_defect_q      <= 1'b0;
      vit_marker_q      <= 1'b0;
      vit_repair_q      <= 1'b0;
    end else if (vit_raw_valid_s16) begin
      vit_primed_q      <= 1'b1;
      vit_pending_q     <= vit_raw_s16[AG_NLANE-1];
      vit_held_q        <= vit_decided_s16;
      vit_held_defect_q <= vit_defect_s16;
      vit_held_marker_q <= vit_marker_s16;
      vit_held_repair_q <= vit_repair_s16;
      vit_valid_q       <= vit_primed_q;
      vit_bits_q        <= {vit_last_s16, vit_held_q};
      vit_defect_q      <= vit_primed_q & vit_held_defect_q;
      vit_marker_q      <= vit_primed_q & vit_held_marker_q;
      vit_repair_q      <= vit_primed_q & vit_held_repair_q;
    end else begin
      vit_valid_q  <= 1'b0;
      vit_defect_q <= 1'b0;
      vit_marker_q <= 1'b0;
      vit_repair_q <= 1'b0;
    end
  end

  assign vit_valid  = vit_valid_q;
  assign vit_bits   = vit_bits_q;
  assign vit_defect = vit_defect_q;
  assign vit_marker = vit_marker_q;
  assign vit_repair = vit_repair_q;

endmodule
