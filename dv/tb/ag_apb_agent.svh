// APB MASTER
typedef enum int {
  AG_APB_OK,
  AG_APB_SLVERR,
  AG_APB_ABANDONED,
  AG_APB_TIMEOUT
} ag_apb_status_e;

class ag_apb_agent;
  virtual ag_apb_if        vif;
  ag_rng                   rng;
  longint                  half_period_fs;
  longint                  first_rise_fs;  // 0 for one half period after time zero
  int                      max_idle;  // idle cycles before an access
  int                      timeout_cycles;
  event                    rise;  // pclk rose, port values sampled just before
  event                    fall;
  bit                      sampled_pready;
  bit                      sampled_pslverr;
  logic             [31:0] sampled_prdata;
  int                      protocol_errors;
  longint                  accesses;
  bit                      busy;
  longint                  access_start_fs;
  bit                      verbose;

  function new(virtual ag_apb_if apb_vif, longint unsigned seed);
    vif = apb_vif;
    rng = new(seed);
    half_period_fs = 5_000_000;  // 100 MHz
    max_idle = 3;
    timeout_cycles = 400;
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 1'b0;
  endfunction

  function void set_frequency_mhz(int mhz);
    half_period_fs = 500_000_000 / mhz;
  endfunction

  task run_clock();
    longint low_fs;
    low_fs = (first_rise_fs > 0) ? first_rise_fs : half_period_fs;
    forever begin
      #(low_fs);
      low_fs = half_period_fs;
      sampled_pready = vif.pready;
      sampled_pslverr = vif.pslverr;
      sampled_prdata = vif.prdata;
      vif.pclk = 1'b1;
      ->rise;
      #(half_period_fs);
      vif.pclk = 1'b0;
      ->fall;
    end
  endtask

  task idle_cycles(int count);
    repeat (count) @(fall);
  endtask

  // One APB4 transfer. Address and controls change only after a falling
  // edge, so the slave never sees them move at its sampling edge.
  task access (input bit write, input logic [11:0] address, input logic [31:0] data,
               input logic [3:0] strobe, output logic [31:0] read_data,
               output ag_apb_status_e status);
    int waited;
    read_data = '0;
    status = AG_APB_TIMEOUT;
    while (busy) @(fall);
    busy = 1'b1;
    idle_cycles(rng.below(max_idle + 1));
    if (!vif.presetn) begin
      busy   = 1'b0;
      status = AG_APB_ABANDONED;
      return;
    end

    // SETUP
    access_start_fs = $time;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = address;
    vif.pwdata = write ? data : 32'(rng.next());
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'(rng.below(8));
    @(rise);
    if (sampled_pready && protocol_errors < 10) begin
      $display("ERROR %0t: ", $time, "APB pready high in the setup phase at %0t", $time);
      protocol_errors++;
    end

    // ACCESS
    @(fall);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      @(rise);
      if (!vif.presetn) begin
        status = AG_APB_ABANDONED;
        ag_cover::hit("apb_abandoned_by_presetn");
        break;
      end
      if (sampled_pready) begin
        status = sampled_pslverr ? AG_APB_SLVERR : AG_APB_OK;
        ag_cover::hit(
            status == AG_APB_OK ? (write ? "apb_write_ok" : "apb_read_ok")
                                          : (write ? "apb_write_error" : "apb_read_error"));
        if (waited == 0) ag_cover::hit("apb_no_wait_state");
        read_data = sampled_prdata;
        if ((status != AG_APB_OK || write) && sampled_prdata != 0 && protocol_errors < 10) begin
          $display("ERROR %0t: ", $time, "APB prdata %h not zero on a write or an error at %0t",
                   sampled_prdata, $time);
          protocol_errors++;
        end
        break;
      end
      waited++;
      if (waited > timeout_cycles) begin
        $display("ERROR %0t: ", $time, "APB access to %h timed out after %0d cycles", address,
                 waited);
        status = AG_APB_TIMEOUT;
        break;
      end
    end
    if (verbose)
      $display(
          "INFO %0t: APB %s %h data %h started %0t ended %s",
          $time,
          write ? "write" : "read",
          address,
          write ? data : read_data,
          access_start_fs,
          status.name()
      );
    @(fall);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  // presetn drops the bus at once, as the master shares that reset
  task watch_reset();
    forever begin
      @(negedge vif.presetn);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    end
  endtask
endclass

// AXI4-STREAM SINK
typedef enum int {
  AG_READY_ALWAYS,
  AG_READY_RANDOM,
  AG_READY_BURSTS,
  AG_READY_HOLD_LOW
} ag_ready_mode_e;

class ag_axis_sink;
  virtual ag_axis_if axis_vif;
  virtual ag_core_if core_vif;
  ag_rng             rng;
  ag_ready_mode_e    mode;
  int unsigned       low_permille;  // random mode
  int unsigned       burst_max;  // bursts mode, longest low stretch
  int                burst_left;

  function new(virtual ag_axis_if stream_vif, virtual ag_core_if clock_vif, longint unsigned seed);
    axis_vif = stream_vif;
    core_vif = clock_vif;
    rng = new(seed);
    mode = AG_READY_ALWAYS;
    low_permille = 300;
    burst_max = 12;
  endfunction

  task run();
    forever begin
      @(negedge core_vif.clk);
      case (mode)
        AG_READY_ALWAYS:   axis_vif.tready = 1'b1;
        AG_READY_HOLD_LOW: axis_vif.tready = 1'b0;
        AG_READY_RANDOM:   axis_vif.tready = !rng.chance(low_permille);
        default: begin
          if (burst_left > 0) begin
            burst_left--;
            axis_vif.tready = 1'b0;
          end else if (rng.chance(low_permille / 8)) begin
            burst_left = rng.below(burst_max) + 1;
            axis_vif.tready = 1'b0;
          end else begin
            axis_vif.tready = 1'b1;
          end
        end
      endcase
    end
  endtask
endclass
