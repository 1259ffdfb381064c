module tb_interp;

  `include "ag_defs.vh"

  localparam int NcoW = 16;
  localparam int WatchdogSlack = 64;  // cycles past the stimulus

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b1;
  logic                 regs_enable = 1'b0;
  logic [AG_WORD_W-1:0] adc_data = '0;
  logic [     NcoW-1:0] regs_nco_max = 16'h8800;
  logic [     NcoW-1:0] tr_nco_step = 16'h4000;
  logic [     NcoW-1:0] tr_nco_corr = '0;
  wire                  interp_valid;
  wire  [AG_WORD_W-1:0] interp_word;

  ag_interp u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs_enable (regs_enable),
      .adc_data    (adc_data),
      .regs_nco_max(regs_nco_max),
      .tr_nco_step (tr_nco_step),
      .tr_nco_corr (tr_nco_corr),
      .interp_valid(interp_valid),
      .interp_word (interp_word)
  );

  always #1 clk = ~clk;

  // STIMULUS AND EXPECTED OUTPUTS
  typedef struct {
    logic                 rst_n;
    logic                 enable;
    logic [AG_WORD_W-1:0] adc;
    logic [NcoW-1:0]      step;
    logic [NcoW-1:0]      corr;
    logic [NcoW-1:0]      nco_max;
  } stim_t;

  typedef struct {
    logic                 valid;
    logic [AG_WORD_W-1:0] word;
  } output_t;

  stim_t       stimulus        [$];
  output_t     expected        [$];
  string       case_name;
  int unsigned cycle = 0;
  int unsigned words = 0;
  int unsigned idle = 0;
  int unsigned errors = 0;
  bit          checking = 1'b0;

  function automatic void load_stimulus(string path);
    int    file;
    int    count;
    int    line_rst_n;
    int    line_enable;
    stim_t entry;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      count = $fscanf(
          file,
          "%d %d %h %h %h %h\n",
          line_rst_n,
          line_enable,
          entry.adc,
          entry.step,
          entry.corr,
          entry.nco_max
      );
      if (count == 6) begin
        entry.rst_n  = line_rst_n[0];
        entry.enable = line_enable[0];
        stimulus.push_back(entry);
      end
    end
    $fclose(file);
  endfunction

  function automatic void load_expected(string path);
    int      file;
    int      count;
    int      valid;
    output_t entry;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      count = $fscanf(file, "%d %h\n", valid, entry.word);
      if (count == 2) begin
        entry.valid = valid[0];
        expected.push_back(entry);
      end
    end
    $fclose(file);
  endfunction

  // MONITOR AND SCOREBOARD
  // Outputs are sampled at the edge that ends their cycle, and both are
  // compared on every cycle. Mismatches are printed rather than raised
  // with $error, which would stop the run at the first one without a
  // verdict.
  always @(posedge clk) begin
    if (checking && cycle < expected.size()) begin
      if (interp_valid !== expected[cycle].valid || interp_word !== expected[cycle].word) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR cycle %0d: want interp_valid %b word %07h, got %b %07h",
              cycle,
              expected[cycle].valid,
              expected[cycle].word,
              interp_valid,
              interp_word
          );
      end else if (interp_valid) words++;
      else idle++;
    end
    cycle <= cycle + 1;
  end

  // WATCHDOG
  // Bounded in simulated time, so a stopped clock or a stuck driver ends
  // the case as well.
  initial begin
    wait (checking);
    repeat (stimulus.size() + WatchdogSlack) #2;
    $display("FAIL tb_interp %s: watchdog after %0d of %0d cycles", case_name, cycle,
             stimulus.size());
    $fatal(1, "tb_interp watchdog");
  end

  // DRIVER
  // Entry n of the stimulus is applied in cycle n, just after its opening edge.
  initial begin
    string stim_path;
    string exp_path;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim= missing");
    if (!$value$plusargs("expect=%s", exp_path)) $fatal(1, "+expect= missing");
    case_name = stim_path;
    load_stimulus(stim_path);
    load_expected(exp_path);
    if (stimulus.size() == 0) $fatal(1, "no stimulus in %s", stim_path);
    if (expected.size() != stimulus.size())
      $fatal(1, "%0d expected cycles for %0d stimulus cycles", expected.size(), stimulus.size());

    checking = 1'b1;
    foreach (stimulus[n]) begin
      #0.2;
      rst_n        = stimulus[n].rst_n;
      regs_enable  = stimulus[n].enable;
      adc_data     = stimulus[n].adc;
      tr_nco_step  = stimulus[n].step;
      tr_nco_corr  = stimulus[n].corr;
      regs_nco_max = stimulus[n].nco_max;
      @(posedge clk);
    end
    #0.2 checking = 1'b0;

    if (words + idle + errors != stimulus.size()) begin
      errors++;
      $display("ERROR %0d of %0d cycles checked", words + idle, stimulus.size());
    end
    if (words == 0) errors++;
    if (errors == 0)
      $display("PASS tb_interp %s: %0d words, %0d idle cycles", case_name, words, idle);
    else $display("FAIL tb_interp %s: %0d errors, %0d words matched", case_name, errors, words);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_interp failed");
  end

endmodule
