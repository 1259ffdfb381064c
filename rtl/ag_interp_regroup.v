// Regrouper that packs one to four channel samples per clock into full words.
module ag_interp_regroup (
    clk,
    rst_n,
    regs_enable,
    interp_valid_s2,
    interp_count_s2,
    interp_sample_s2,
    interp_valid,
    interp_word
);

  `include "ag_defs.vh"

  parameter integer SAMPLE_W = AG_SW;

  localparam integer HELD_W = 3;  // one bit spare, so that an overflow is visible to the checker
  localparam integer STORE = 3;
  localparam integer JOINED = STORE + AG_NLANE;
  localparam integer TOTAL_W = HELD_W + 1;
  localparam [TOTAL_W-1:0] WORD_SAMPLES = AG_NLANE[TOTAL_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire interp_valid_s2;
  input wire [AG_INTERP_COUNT_W-1:0] interp_count_s2;
  input wire [AG_NLANE*SAMPLE_W-1:0] interp_sample_s2;  // earliest in the low bits
  output reg interp_valid;
  output reg [AG_NLANE*SAMPLE_W-1:0] interp_word;

  reg [HELD_W-1:0] interp_held_q;
  reg [STORE*SAMPLE_W-1:0] interp_store_q;  // earliest in the low bits

  // JOIN
  // The new samples go in behind the held ones. Slots past the held count
  // plus the new count hold unused lanes and are never read.
  wire [TOTAL_W-1:0] interp_total = {1'b0, interp_held_q} + {1'b0, interp_count_s2};
  wire interp_full = (interp_total >= WORD_SAMPLES);
  reg [JOINED*SAMPLE_W-1:0] interp_joined;

  always @(*) begin
    case (interp_held_q)
      3'd0: interp_joined = {{STORE * SAMPLE_W{1'b0}}, interp_sample_s2};
      3'd1:
      interp_joined = {
        {(STORE - 1) * SAMPLE_W{1'b0}}, interp_sample_s2, interp_store_q[0+:SAMPLE_W]
      };
      3'd2: interp_joined = {{SAMPLE_W{1'b0}}, interp_sample_s2, interp_store_q[0+:2*SAMPLE_W]};
      default: interp_joined = {interp_sample_s2, interp_store_q};
    endcase
  end

  // WORD AND REMAINDER
  wire [HELD_W-1:0] interp_left = interp_full ? interp_total[HELD_W-1:0] - WORD_SAMPLES[HELD_W-1:0] :
      interp_total[HELD_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_held_q  <= {HELD_W{1'b0}};
      interp_store_q <= {STORE * SAMPLE_W{1'b0}};
      interp_valid   <= 1'b0;
      interp_word    <= {AG_NLANE * SAMPLE_W{1'b0}};
    end else if (!regs_enable) begin
      interp_held_q  <= {HELD_W{1'b0}};
      interp_store_q <= {STORE * SAMPLE_W{1'b0}};
      interp_valid   <= 1'b0;
      interp_word    <= {AG_NLANE * SAMPLE_W{1'b0}};
    end else begin
      interp_valid <= interp_valid_s2 & interp_full;
      if (interp_valid_s2) begin
        interp_held_q <= interp_left;
        if (interp_full) begin
          interp_word    <= interp_joined[0+:AG_NLANE*SAMPLE_W];
          interp_store_q <= interp_joined[AG_NLANE*SAMPLE_W+:STORE*SAMPLE_W];
        end else begin
          interp_store_q <= interp_joined[0+:STORE*SAMPLE_W];
        end
      end
    end
  end

endmodule
