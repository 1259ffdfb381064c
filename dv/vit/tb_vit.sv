module tb_vit;

  `include "ag_defs.vh"

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    vit_enable = 1'b0;
  logic                    eq_valid_s4 = 1'b0;
  logic [  AG_YWORD_W-1:0] eq_word_s4 = '0;
  logic                    eq_defect_s4 = 1'b0;
  logic                    eq_marker_s4 = 1'b0;
  logic [AG_LVL_BUS_W-1:0] lvl_levels = '0;
  wire                     vit_valid;
  wire  [    AG_NLANE-1:0] vit_bits;
  wire                     vit_defect;
  wire                     vit_marker;
  wire                     vit_repair;

  ag_vit u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .vit_enable  (vit_enable),
      .eq_valid_s4 (eq_valid_s4),
      .eq_word_s4  (eq_word_s4),
      .eq_defect_s4(eq_defect_s4),
      .eq_marker_s4(eq_marker_s4),
      .lvl_levels  (lvl_levels),
      .vit_valid   (vit_valid),
      .vit_bits    (vit_bits),
      .vit_defect  (vit_defect),
      .vit_marker  (vit_marker),
      .vit_repair  (vit_repair)
  );

  always #1 clk = ~clk;

  // EXPECTED BUNDLES
  typedef struct {
    int unsigned cycle;
    logic [3:0]  bits;
    logic        repair;
    logic        defect;
    logic        marker;
  } bundle_t;

  bundle_t expected[$];
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned repairs = 0;
  bit stimulus_done = 1'b0;

  function automatic void load_expected(string path);
    int      file;
    int      count;
    bundle_t entry;
    int      bits;
    int      repair;
    int      defect;
    int      marker;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      count = $fscanf(file, "%d %h %d %d %d\n", entry.cycle, bits, repair, defect, marker);
      if (count == 5) begin
        entry.bits   = bits[3:0];
        entry.repair = repair[0];
        entry.defect = defect[0];
        entry.marker = marker[0];
        expected.push_back(entry);
      end
    end
    $fclose(file);
  endfunction

  // MONITOR AND SCOREBOARD
  // Outputs are sampled at the edge that ends their cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      // outputs are checked once a reset has been seen
    end else if (vit_valid) begin
      if (expected.size() == 0) begin
        errors++;
        if (errors <= 20) $error("cycle %0d: unexpected bundle %b", cycle, vit_bits);
      end else begin
        bundle_t want;
        want = expected.pop_front();
        checked++;
        if (vit_repair) repairs++;
        if (want.cycle != cycle || want.bits != vit_bits || want.repair != vit_repair ||
            want.defect != vit_defect || want.marker != vit_marker) begin
          errors++;
          if (errors <= 20) begin
            $error("cycle %0d: got bits %b repair %b defect %b marker %b", cycle, vit_bits,
                   vit_repair, vit_defect, vit_marker);
            $display("  want cycle %0d bits %b repair %b defect %b marker %b", want.cycle,
                     want.bits, want.repair, want.defect, want.marker);
          end
        end
      end
    end else if (vit_repair || vit_marker || vit_defect) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: flag without vit_valid", cycle);
    end
    cycle <= cycle + 1;
  end

  // DRIVER
  // Line n of the stimulus is applied in cycle n, just after its opening edge.
  initial begin
    string stim_path;
    string exp_path;
    int    file;
    int    count;
    int    line_rst_n;
    int    line_enable;
    int    line_valid;
    int    line_defect;
    int    line_marker;
    logic [AG_YWORD_W-1:0] line_word;
    logic [AG_LVL_BUS_W-1:0] line_levels;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim= missing");
    if (!$value$plusargs("expect=%s", exp_path)) $fatal(1, "+expect= missing");
    load_expected(exp_path);
    if (expected.size() == 0) $fatal(1, "no expected bundles in %s", exp_path);

    file = $fopen(stim_path, "r");
    if (file == 0) $fatal(1, "cannot open %s", stim_path);
    while (!$feof(
        file
    )) begin
      count = $fscanf(
          file,
          "%d %d %d %h %h %d %d\n",
          line_rst_n,
          line_enable,
          line_valid,
          line_word,
          line_levels,
          line_defect,
          line_marker
      );
      if (count == 7) begin
        #0.2;
        rst_n        = line_rst_n[0];
        vit_enable   = line_enable[0];
        eq_valid_s4  = line_valid[0];
        eq_word_s4   = line_word;
        lvl_levels   = line_levels;
        eq_defect_s4 = line_defect[0];
        eq_marker_s4 = line_marker[0];
        @(posedge clk);
      end
    end
    $fclose(file);

    repeat (4) @(posedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d expected bundles never appeared, next at cycle %0d", expected.size(),
             expected[0].cycle);
    end
    if (checked == 0) errors++;
    if (errors == 0)
      $display("PASS tb_vit %s: %0d bundles, %0d repairs", stim_path, checked, repairs);
    else $display("FAIL tb_vit %s: %0d errors, %0d bundles checked", stim_path, errors, checked);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_vit failed");
  end

endmodule
