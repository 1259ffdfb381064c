// NRZI conversion, drop policy and AXI4-Stream master of the bit stream.
module ag_out (
    clk,
    rst_n,
    regs_enable,
    vit_valid,
    vit_bits,
    vit_defect,
    vit_marker,
    tr_phase_lock,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    out_drop,
    out_marker_done
);

  `include "ag_defs.vh"

  parameter integer VARIANT = AG_VARIANT_S;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire vit_valid;
  input wire [AG_NLANE-1:0] vit_bits;
  input wire vit_defect;
  input wire vit_marker;
  input wire tr_phase_lock;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AG_TDATA_W-1:0] m_axis_tdata;
  output wire [AG_TUSER_W-1:0] m_axis_tuser;
  output wire out_drop;
  output wire out_marker_done;

  localparam integer DEPTH = (VARIANT == AG_VARIANT_A) ? AG_OUT_FIFO_DEPTH : 0;
  localparam integer BEAT_W = AG_NLANE + AG_TUSER_W;  // tuser above the NRZI bits
  localparam integer COUNT_W = (DEPTH > 0) ? $clog2(DEPTH + 1) : 1;
  localparam [AG_GAP_COUNT_W-1:0] GAP_MAX = {AG_GAP_COUNT_W{1'b1}};

  // PRESENTED BEAT
  reg                       out_valid_q;
  reg  [        BEAT_W-1:0] out_beat_q;

  // GAP STATE AND NRZ HISTORY
  reg  [AG_GAP_COUNT_W-1:0] out_gap_count_q;
  reg                       out_gap_commit_q;
  reg                       out_last_nrz_q;

  // ARRIVING BEAT
  wire                      out_arrive;
  wire [      AG_NLANE-1:0] out_nrzi;
  wire [    AG_TUSER_W-1:0] out_user;
  wire [        BEAT_W-1:0] out_beat;

  // QUEUE CONTROL
  wire                      out_accept;
  wire [       COUNT_W-1:0] out_fifo_count;
  wire [        BEAT_W-1:0] out_fifo_head;
  wire                      out_fifo_pop;
  wire                      out_slot_free;
  wire                      out_room;
  wire                      out_keep;

  // ARRIVAL AND NRZI
  assign out_arrive = regs_enable & vit_valid;
  assign out_nrzi   = vit_bits ^ {vit_bits[AG_NLANE-2:0], out_last_nrz_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last_nrz_q <= 1'b0;
    end else if (!regs_enable) begin
      out_last_nrz_q <= 1'b0;
    end else if (out_arrive) begin
      out_last_nrz_q <= vit_bits[AG_NLANE-1];
    end
  end

  // SIDEBAND
  assign out_user[AG_TU_DEFECT] = vit_defect;
  assign out_user[AG_TU_NOLOCK] = ~tr_phase_lock;
  assign out_user[AG_TU_GAP] = (out_gap_count_q != {AG_GAP_COUNT_W{1'b0}});
  assign out_user[AG_TU_COMMIT] = vit_marker | out_gap_commit_q;
  assign out_user[AG_TU_COUNT+:AG_GAP_COUNT_W] = out_gap_count_q;
  assign out_beat = {out_user, out_nrzi};

  // KEEP OR DROP
  // The presented slot is free after this edge when it is empty or its
  // beat leaves with nothing queued behind it.
  assign out_accept = out_valid_q & m_axis_tready;
  assign out_fifo_pop = regs_enable & out_accept & (out_fifo_count != {COUNT_W{1'b0}});
  assign out_slot_free = ~out_valid_q | (out_accept & ~out_fifo_pop);
  assign out_keep = out_arrive & (out_slot_free | out_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_gap_count_q  <= {AG_GAP_COUNT_W{1'b0}};
      out_gap_commit_q <= 1'b0;
    end else if (!regs_enable || out_keep) begin
      out_gap_count_q  <= {AG_GAP_COUNT_W{1'b0}};
      out_gap_commit_q <= 1'b0;
    end else if (out_arrive) begin
      if (out_gap_count_q != GAP_MAX) begin
        out_gap_count_q <= out_gap_count_q + 1'b1;
      end
      out_gap_commit_q <= out_gap_commit_q | vit_marker;
    end
  end

  // PRESENTED BEAT
  // Only rst_n withdraws a presented beat. A disable discards the queue
  // behind it but leaves the beat itself until its handshake.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_beat_q  <= {BEAT_W{1'b0}};
    end else if (out_slot_free) begin
      out_valid_q <= out_keep;
      if (out_keep) begin
        out_beat_q <= out_beat;
      end
    end else if (out_fifo_pop) begin
      out_beat_q <= out_fifo_head;
    end
  end

  // QUEUE
  generate
    if (DEPTH > 0) begin : g_fifo
      localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      localparam integer LAST = DEPTH - 1;
      localparam [PTR_W-1:0] PTR_LAST = LAST[PTR_W-1:0];
      localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

      reg [DEPTH*BEAT_W-1:0] out_fifo_mem;
      reg [PTR_W-1:0] out_fifo_rd_q;
      reg [PTR_W-1:0] out_fifo_wr_q;
      reg [COUNT_W-1:0] out_fifo_count_q;
      wire out_fifo_push;

      // A pop at this edge makes room for the arriving beat.
      assign out_room = out_fifo_pop | (out_fifo_count_q != FULL);
      assign out_fifo_push = out_keep & ~out_slot_free;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_fifo_rd_q    <= {PTR_W{1'b0}};
          out_fifo_wr_q    <= {PTR_W{1'b0}};
          out_fifo_count_q <= {COUNT_W{1'b0}};
        end else if (!regs_enable) begin
          out_fifo_rd_q    <= {PTR_W{1'b0}};
          out_fifo_wr_q    <= {PTR_W{1'b0}};
          out_fifo_count_q <= {COUNT_W{1'b0}};
        end else begin
          if (out_fifo_pop) begin
            out_fifo_rd_q <= (out_fifo_rd_q == PTR_LAST) ? {PTR_W{1'b0}} : out_fifo_rd_q + 1'b1;
          end
          if (out_fifo_push) begin
            out_fifo_wr_q <= (out_fifo_wr_q == PTR_LAST) ? {PTR_W{1'b0}} : out_fifo_wr_q + 1'b1;
          end
          if (out_fifo_push && !out_fifo_pop) begin
            out_fifo_count_q <= out_fifo_count_q + 1'b1;
          end else if (out_fifo_pop && !out_fifo_push) begin
            out_fifo_count_q <= out_fifo_count_q - 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (out_fifo_push) begin
          out_fifo_mem[out_fifo_wr_q*BEAT_W+:BEAT_W] <= out_beat;
        end
      end

      assign out_fifo_count = out_fifo_count_q;
      assign out_fifo_head  = out_fifo_mem[out_fifo_rd_q*BEAT_W+:BEAT_W];
    end else begin : g_no_fifo
      assign out_fifo_count = {COUNT_W{1'b0}};
      assign out_fifo_head  = {BEAT_W{1'b0}};
      assign out_room       = 1'b0;
    end
  endgenerate

  // OUTPUTS
  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata = {{(AG_TDATA_W - AG_NLANE) {1'b0}}, out_beat_q[AG_NLANE-1:0]};
  assign m_axis_tuser = out_beat_q[BEAT_W-1-:AG_TUSER_W];
  assign out_drop = out_arrive & ~out_keep;
  assign out_marker_done = out_arrive & vit_marker;

endmodule
