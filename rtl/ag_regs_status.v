// Sticky clamp bits, interrupt status and enable, and the saturating event counters.
module ag_regs_status (
    clk,
    rst_n,
    regs_enable,
    status_sticky_w1c,
    status_int_w1c,
    status_enable_wr,
    status_clear_wr,
    status_count_wr,
    status_wmask,
    status_wbits,
    status_commit,
    cond_defect,
    tr_phase_lock,
    tr_clamp_min,
    tr_clamp_max,
    tr_sync_miss,
    out_drop,
    vit_repair,
    qual_done,
    snap_done,
    status_sticky,
    status_int,
    status_int_enable,
    status_cnt_drop,
    status_cnt_defect,
    status_cnt_repair,
    status_cnt_sync_miss,
    status_cnt_lock_loss,
    irq
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer DATA_W = 32;
  localparam integer CNT_W = AG_CNT_W;
  localparam integer STICKY_W = 2;
  localparam [CNT_W-1:0] CNT_BELOW_MAX = {{(CNT_W - 1) {1'b1}}, 1'b0};

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire status_sticky_w1c;
  input wire status_int_w1c;
  input wire status_enable_wr;
  input wire status_clear_wr;
  input wire [AG_NCNT-1:0] status_count_wr;  // one write strobe per counter, CNT_CLEAR bit order
  input wire [DATA_W-1:0] status_wmask;
  input wire [DATA_W-1:0] status_wbits;
  input wire status_commit;
  input wire cond_defect;
  input wire tr_phase_lock;
  input wire tr_clamp_min;
  input wire tr_clamp_max;
  input wire tr_sync_miss;
  input wire out_drop;
  input wire vit_repair;
  input wire qual_done;
  input wire snap_done;
  output wire [STICKY_W-1:0] status_sticky;
  output wire [AG_NIRQ-1:0] status_int;
  output wire [AG_NIRQ-1:0] status_int_enable;
  output wire [CNT_W-1:0] status_cnt_drop;
  output wire [CNT_W-1:0] status_cnt_defect;
  output wire [CNT_W-1:0] status_cnt_repair;
  output wire [CNT_W-1:0] status_cnt_sync_miss;
  output wire [CNT_W-1:0] status_cnt_lock_loss;
  output wire irq;

  reg                      defect_prev;
  reg                      phase_lock_prev;
  reg  [     STICKY_W-1:0] sticky_q;
  reg  [      AG_NIRQ-1:0] int_q;
  reg  [      AG_NIRQ-1:0] int_enable_q;
  reg                      irq_q;
  wire [AG_NCNT*CNT_W-1:0] count_bus;

  wire                     defect_start;
  wire                     defect_end;
  wire                     lock_gain;
  wire                     lock_loss;
  wire [     STICKY_W-1:0] sticky_set;
  wire [     STICKY_W-1:0] sticky_next;
  wire [      AG_NIRQ-1:0] int_set;
  wire [      AG_NIRQ-1:0] int_next;
  wire [      AG_NIRQ-1:0] int_enable_next;
  wire [      AG_NCNT-1:0] count_event;
  wire [      AG_NCNT-1:0] count_clear;
  wire [      AG_NCNT-1:0] count_saturate;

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
  assign lock_gain = tr_phase_lock & ~phase_lock_prev;

  // The lock flags clear one edge after the enable does, so a fall caused by
  // the disable is seen with the enable already low and is no loss of lock.
  assign lock_loss = ~tr_phase_lock & phase_lock_prev & regs_enable;

  // STICKY CLAMP BITS
  assign sticky_set[AG_SK_DCO_MIN] = tr_clamp_min;
  assign sticky_set[AG_SK_DCO_MAX] = tr_clamp_max;
  assign sticky_next = (sticky_q & ~(status_sticky_w1c ? status_wbits[STICKY_W-1:0] :
      {STICKY_W{1'b0}})) | sticky_set;

  // INTERRUPT STATUS AND ENABLE
  assign int_set[AG_IRQ_LOCK_GAIN] = lock_gain;
  assign int_set[AG_IRQ_DEFECT_START] = defect_start;
  assign int_set[AG_IRQ_DEFECT_END] = defect_end;
  assign int_set[AG_IRQ_DROP] = out_drop;
  assign int_set[AG_IRQ_COMMIT] = status_commit;
  assign int_set[AG_IRQ_LOCK_LOSS] = lock_loss;
  assign int_set[AG_IRQ_CNT_SAT] = |count_saturate;
  assign int_set[AG_IRQ_QUAL] = qual_done;
  assign int_set[AG_IRQ_SNAP] = snap_done;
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

  // COUNTER EVENTS
  assign count_event[AG_CC_DROP] = out_drop;
  assign count_event[AG_CC_DEFECT] = defect_start;
  assign count_event[AG_CC_REPAIR] = vit_repair;
  assign count_event[AG_CC_SYNC_MISS] = tr_sync_miss;
  assign count_event[AG_CC_LOCK_LOSS] = lock_loss;

  // COUNTERS
  // A write or clear gives the base value and the event of the same edge is
  // added to it, so neither loses a count.
  genvar counter;
  generate
    for (counter = 0; counter < AG_NCNT; counter = counter + 1) begin : g_count
      reg  [CNT_W-1:0] count_q;
      wire [CNT_W-1:0] count_base;
      wire             count_step;

      assign count_clear[counter] = status_clear_wr & status_wbits[counter];
      assign count_base = status_count_wr[counter] ? ((count_q & ~status_wmask) | status_wbits)
          : count_clear[counter] ? {CNT_W{1'b0}} : count_q;
      assign count_step = count_event[counter] & ~&count_base;
      assign count_saturate[counter] = count_event[counter] & (count_base == CNT_BELOW_MAX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CNT_W{1'b0}};
        end else if (status_count_wr[counter] | count_clear[counter] | count_step) begin
          count_q <= count_base + {{(CNT_W - 1) {1'b0}}, count_step};
        end
      end

      assign count_bus[counter*CNT_W+:CNT_W] = count_q;
    end
  endgenerate

  // OUTPUTS
  assign status_sticky        = sticky_q;
  assign status_int           = int_q;
  assign status_int_enable    = int_enable_q;
  assign status_cnt_drop      = count_bus[AG_CC_DROP*CNT_W+:CNT_W];
  assign status_cnt_defect    = count_bus[AG_CC_DEFECT*CNT_W+:CNT_W];
  assign status_cnt_repair    = count_bus[AG_CC_REPAIR*CNT_W+:CNT_W];
  assign status_cnt_sync_miss = count_bus[AG_CC_SYNC_MISS*CNT_W+:CNT_W];
  assign status_cnt_lock_loss = count_bus[AG_CC_LOCK_LOSS*CNT_W+:CNT_W];
  assign irq                  = irq_q;

endmodule
