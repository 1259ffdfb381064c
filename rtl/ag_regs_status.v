// Sticky clamp bits, interrupt status and enable, and the saturating event counters.
module ag_regs_status (
    clk,
    rst_n,
    status_sticky_w1c,
    status_int_w1c,
    status_enable_wr,
    status_clear_wr,
    status_wmask,
    status_wbits,
    status_commit,
    cond_defect,
    tr_phase_lock,
    tr_clamp_min,
    tr_clamp_max,
    out_drop,
    vit_repair,
    status_sticky,
    status_int,
    status_int_enable,
    status_cnt_drop,
    status_cnt_defect,
    status_cnt_repair,
    irq
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer CNT_W = 32;
  localparam integer STICKY_W = 2;

  input wire clk;
  input wire rst_n;
  input wire status_sticky_w1c;
  input wire status_int_w1c;
  input wire status_enable_wr;
  input wire status_clear_wr;
  input wire [AG_NIRQ-1:0] status_wmask;
  input wire [AG_NIRQ-1:0] status_wbits;
  input wire status_commit;
  input wire cond_defect;
  input wire tr_phase_lock;
  input wire tr_clamp_min;
  input wire tr_clamp_max;
  input wire out_drop;
  input wire vit_repair;
  output wire [STICKY_W-1:0] status_sticky;
  output wire [AG_NIRQ-1:0] status_int;
  output wire [AG_NIRQ-1:0] status_int_enable;
  output wire [CNT_W-1:0] status_cnt_drop;
  output wire [CNT_W-1:0] status_cnt_defect;
  output wire [CNT_W-1:0] status_cnt_repair;
  output wire irq;

  reg                 defect_prev;
  reg                 phase_lock_prev;
  reg  [STICKY_W-1:0] sticky_q;
  reg  [ AG_NIRQ-1:0] int_q;
  reg  [ AG_NIRQ-1:0] int_enable_q;
  reg                 irq_q;
  reg  [   CNT_W-1:0] cnt_drop_q;
  reg  [   CNT_W-1:0] cnt_defect_q;
  reg  [   CNT_W-1:0] cnt_repair_q;

  wire                defect_start;
  wire                defect_end;
  wire [STICKY_W-1:0] sticky_set;
  wire [STICKY_W-1:0] sticky_next;
  wire [ AG_NIRQ-1:0] int_set;
  wire [ AG_NIRQ-1:0] int_next;
  wire [ AG_NIRQ-1:0] int_enable_next;
  wire                clear_drop;
  wire                clear_defect;
  wire                clear_repair;

  // EVENT EDGES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defect_prev     <= 1'b0;
      phase_lock_prev <= 1'b0;
    end else begin
      defect_prev     <= cond_defect;
      phase_lock_prev <= tr_phase_lock;
    end
  end

  assign defect_start = cond_defect & ~defect_prev;
  assign defect_end = ~cond_defect & defect_prev;

  // STICKY CLAMP BITS
  assign sticky_set[AG_SK_DCO_MIN] = tr_clamp_min;
  assign sticky_set[AG_SK_DCO_MAX] = tr_clamp_max;
  assign sticky_next = (sticky_q & ~(status_sticky_w1c ? status_wbits[STICKY_W-1:0] :
      {STICKY_W{1'b0}})) | sticky_set;

  // INTERRUPT STATUS AND ENABLE
  assign int_set[AG_IRQ_LOCK] = tr_phase_lock ^ phase_lock_prev;
  assign int_set[AG_IRQ_DEFECT_START] = defect_start;
  assign int_set[AG_IRQ_DEFECT_END] = defect_end;
  assign int_set[AG_IRQ_DROP] = out_drop;
  assign int_set[AG_IRQ_COMMIT] = status_commit;
  assign int_next = (int_q & ~(status_int_w1c ? status_wbits[AG_NIRQ-1:0] :
      {AG_NIRQ{1'b0}})) | int_set;
  assign int_enable_next = status_enable_wr ? ((int_enable_q & ~status_wmask[AG_NIRQ-1:0]) |
      status_wbits[AG_NIRQ-1:0]) : int_enable_q;

  // The interrupt is registered from the next state, so irq always equals
  // the OR of INT_STATUS and INT_ENABLE as software reads them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q     <= {STICKY_W{1'b0}};
      int_q        <= {AG_NIRQ{1'b0}};
      int_enable_q <= {AG_NIRQ{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      sticky_q     <= sticky_next;
      int_q        <= int_next;
      int_enable_q <= int_enable_next;
      irq_q        <= |(int_next & int_enable_next);
    end
  end

  // COUNTERS
  assign clear_drop   = status_clear_wr & status_wbits[AG_CC_DROP];
  assign clear_defect = status_clear_wr & status_wbits[AG_CC_DEFECT];
  assign clear_repair = status_clear_wr & status_wbits[AG_CC_REPAIR];

  // A clear and an event at one edge leave the count at one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_drop_q   <= {CNT_W{1'b0}};
      cnt_defect_q <= {CNT_W{1'b0}};
      cnt_repair_q <= {CNT_W{1'b0}};
    end else begin
      if (clear_drop) begin
        cnt_drop_q <= {{(CNT_W - 1) {1'b0}}, out_drop};
      end else if (out_drop & ~&cnt_drop_q) begin
        cnt_drop_q <= cnt_drop_q + 1'b1;
      end

      if (clear_defect) begin
        cnt_defect_q <= {{(CNT_W - 1) {1'b0}}, defect_start};
      end else if (defect_start & ~&cnt_defect_q) begin
        cnt_defect_q <= cnt_defect_q + 1'b1;
      end

      if (clear_repair) begin
        cnt_repair_q <= {{(CNT_W - 1) {1'b0}}, vit_repair};
      end else if (vit_repair & ~&cnt_repair_q) begin
        cnt_repair_q <= cnt_repair_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign status_sticky     = sticky_q;
  assign status_int        = int_q;
  assign status_int_enable = int_enable_q;
  assign status_cnt_drop   = cnt_drop_q;
  assign status_cnt_defect = cnt_defect_q;
  assign status_cnt_repair = cnt_repair_q;
  assign irq               = irq_q;

endmodule
