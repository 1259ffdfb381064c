// APB4 slave that carries each access into the core domain by a four-phase handshake.
module ag_apb_bridge (
    pclk,
    presetn,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    apb_req,
    apb_addr,
    apb_write,
    apb_wdata,
    apb_strb,
    regs_ack,
    regs_rdata,
    regs_err,
    regs_core_ready
);

  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer PROT_W = 3;

  input wire pclk;
  input wire presetn;  // APB reset, already synchronized to pclk
  input wire rst_n;  // raw core reset, only clears the capture flop
  input wire [ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [DATA_W-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PROT_W-1:0] pprot;  // protection attributes are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire apb_req;
  output wire [ADDR_W-1:0] apb_addr;
  output wire apb_write;
  output wire [DATA_W-1:0] apb_wdata;
  output wire [STRB_W-1:0] apb_strb;
  input wire regs_ack;  // performed
  input wire [DATA_W-1:0] regs_rdata;
  input wire regs_err;  // refused
  input wire regs_core_ready;

  // STATES
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQ = 2'd1;
  localparam [STATE_W-1:0] ST_RESP = 2'd2;
  localparam integer SYNC_N = 2;  // synchronizer depth, edges until a sample is current

  reg  [STATE_W-1:0] apb_state;
  reg  [ SYNC_N-1:0] apb_settle;  // edges since presetn release
  reg  [ SYNC_N-1:0] apb_age;  // edges since the request rose
  reg                apb_req_q;
  reg  [ ADDR_W-1:0] apb_addr_q;
  reg                apb_write_q;
  reg  [ DATA_W-1:0] apb_wdata_q;
  reg  [ STRB_W-1:0] apb_strb_q;
  reg  [ DATA_W-1:0] apb_rdata_q;
  reg                apb_ready_q;
  reg                apb_err_q;
  reg                apb_core_seen;

  wire               apb_ack_s;
  wire               apb_err_s;
  wire               apb_core_seen_s;
  wire               apb_ready_s;
  wire               apb_settled;
  wire               apb_start;
  wire               apb_raise;
  wire               apb_abort;

  // CROSSINGS
  // Each answer line has its own synchronizer. Only regs_rdata is taken
  // without one, and the core moves it only with a performed answer.
  ag_sync #(
      .RESET_VALUE(1)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (regs_ack),
      .q    (apb_ack_s)
  );

  ag_sync #(
      .RESET_VALUE(1)
  ) u_err_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (regs_err),
      .q    (apb_err_s)
  );

  ag_sync #(
      .RESET_VALUE(0)
  ) u_ready_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (regs_core_ready),
      .q    (apb_ready_s)
  );

  // Core reset capture. Only this flop sees rst_n, and the synchronizer
  // behind it keeps the asynchronous clear away from the bridge logic.
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      apb_core_seen <= 1'b0;
    end else begin
      apb_core_seen <= 1'b1;
    end
  end

  ag_sync #(
      .RESET_VALUE(0)
  ) u_core_seen_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (apb_core_seen),
      .q    (apb_core_seen_s)
  );

  // SETTLING AFTER PRESETN
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_settle <= {SYNC_N{1'b0}};
    end else begin
      apb_settle <= {apb_settle[SYNC_N-2:0], 1'b1};
    end
  end

  assign apb_settled = apb_settle[SYNC_N-1];
  assign apb_start   = (apb_state == ST_IDLE) & psel & apb_settled;
  assign apb_raise   = apb_start & apb_ready_s & ~apb_ack_s & ~apb_err_s;

  // Abort only on a reset seen SYNC_N edges after the request rose. Such a
  // reset overlapped the high request, so the core answers it with an error
  // or not at all. An older low copy may come from a reset that ended before
  // the request rose, and the core may be performing that request.
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_age <= {SYNC_N{1'b0}};
    end else if (apb_raise) begin
      apb_age <= {SYNC_N{1'b0}};
    end else begin
      apb_age <= {apb_age[SYNC_N-2:0], 1'b1};
    end
  end

  assign apb_abort = apb_age[SYNC_N-1] & ~apb_core_seen_s;

  // ACCESS SEQUENCE
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state   <= ST_IDLE;
      apb_req_q   <= 1'b0;
      apb_ready_q <= 1'b0;
      apb_err_q   <= 1'b0;
      apb_rdata_q <= {DATA_W{1'b0}};
    end else begin
      case (apb_state)
        ST_IDLE: begin
          if (apb_start & penable & ~apb_ready_s) begin
            apb_state   <= ST_RESP;
            apb_ready_q <= 1'b1;
            apb_err_q   <= 1'b1;
          end else if (apb_raise) begin
            apb_state <= ST_REQ;
            apb_req_q <= 1'b1;
          end
        end

        ST_REQ: begin
          if (apb_abort | apb_err_s) begin
            apb_state   <= ST_RESP;
            apb_req_q   <= 1'b0;
            apb_ready_q <= 1'b1;
            apb_err_q   <= 1'b1;
          end else if (apb_ack_s) begin
            apb_state   <= ST_RESP;
            apb_req_q   <= 1'b0;
            apb_ready_q <= 1'b1;
            apb_rdata_q <= apb_write_q ? {DATA_W{1'b0}} : regs_rdata;
          end
        end

        default: begin
          apb_state   <= ST_IDLE;
          apb_ready_q <= 1'b0;
          apb_err_q   <= 1'b0;
          apb_rdata_q <= {DATA_W{1'b0}};
        end
      endcase
    end
  end

  // Held access. These flops have no reset, so a presetn in mid-handshake
  // never changes what the core may still be decoding.
  always @(posedge pclk) begin
    if (apb_raise) begin
      apb_addr_q  <= paddr;
      apb_write_q <= pwrite;
      apb_wdata_q <= pwdata;
      apb_strb_q  <= pstrb;
    end
  end

  // OUTPUTS
  assign apb_req   = apb_req_q;
  assign apb_addr  = apb_addr_q;
  assign apb_write = apb_write_q;
  assign apb_wdata = apb_wdata_q;
  assign apb_strb  = apb_strb_q;
  assign prdata    = apb_rdata_q;
  assign pready    = apb_ready_q;
  assign pslverr   = apb_err_q;

endmodule
