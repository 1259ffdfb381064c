// Gate-level netlist started from X must leave reset with every control output known.
`timescale 1ps / 1ps

module ag_gate_reset_tb;

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer PROT_W = 3;
  localparam integer CLK_HALF = 1175;  // 2.35 ns core clock
  localparam integer PCLK_HALF = 5000;  // 10 ns APB clock
  localparam integer RESET_PCLKS = 8;
  localparam integer SETTLE_CLKS = 16;
  localparam integer CHECK_CLKS = 512;
  localparam [DATA_W-1:0] DCO_TEST_VALUE = 32'd12345;

  // Variant A holds dco_word at its reset value.
  parameter integer VARIANT = AG_VARIANT_S;
  localparam [AG_DCO_W-1:0] DCO_EXPECTED =
      VARIANT == AG_VARIANT_A ? AG_DCO_INIT_RESET : DCO_TEST_VALUE[AG_DCO_W-1:0];

  reg clk;
  reg rst_n;
  reg pclk;
  reg presetn;
  reg [ADDR_W-1:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [DATA_W-1:0] pwdata;
  reg [STRB_W-1:0] pstrb;
  reg [PROT_W-1:0] pprot;
  reg [AG_WORD_W-1:0] adc_data;
  reg m_axis_tready;

  wire [DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire adc_en;
  wire [AG_DCO_W-1:0] dco_word;
  wire m_axis_tvalid;
  wire [AG_TDATA_W-1:0] m_axis_tdata;
  wire [AG_TUSER_W-1:0] m_axis_tuser;
  wire irq;

  integer errors;
  integer cycle;
  reg [DATA_W-1:0] read_data;

  ag_prml_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .adc_data     (adc_data),
      .adc_en       (adc_en),
      .dco_word     (dco_word),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
  );

  // CLOCKS
  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    forever #PCLK_HALF pclk = ~pclk;
  end

  // APB TRANSFER
  task apb_access;
    input write;
    input [ADDR_W-1:0] address;
    input [DATA_W-1:0] data;
    begin
      @(negedge pclk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = data;
      pstrb = {STRB_W{1'b1}};
      @(negedge pclk);
      penable = 1'b1;
      @(posedge pclk);
      while (pready !== 1'b1) @(posedge pclk);
      read_data = prdata;
      if (pslverr !== 1'b0) begin
        $display("FAIL APB access to %h ended with pslverr %b", address, pslverr);
        errors = errors + 1;
      end
      @(negedge pclk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // KNOWN-VALUE CHECK
  task check_known;
    input [8*16-1:0] name;
    input [DATA_W-1:0] value;
    begin
      if (^value === 1'bx) begin
        if (errors < 20) $display("FAIL cycle %0d: %0s is %b", cycle, name, value);
        errors = errors + 1;
      end
    end
  endtask

  // The ports are idle and both resets are asserted from time zero, so every
  // register of the netlist starts at X.
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    presetn = 1'b0;
    paddr = {ADDR_W{1'b0}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = {DATA_W{1'b0}};
    pstrb = {STRB_W{1'b0}};
    pprot = {PROT_W{1'b0}};
    adc_data = {AG_WORD_W{1'b0}};
    m_axis_tready = 1'b1;

    repeat (RESET_PCLKS) @(posedge pclk);
    @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (SETTLE_CLKS) @(negedge clk);

    // One read and one write through the bridge, so the bus outputs are also
    // seen after a transfer.
    apb_access(1'b0, AG_REG_ID, {DATA_W{1'b0}});
    if (read_data !== AG_ID_VALUE) begin
      $display("FAIL ID reads %h", read_data);
      errors = errors + 1;
    end
    apb_access(1'b1, AG_REG_DCO_INIT, DCO_TEST_VALUE);
    repeat (SETTLE_CLKS) @(negedge clk);
    if (dco_word !== DCO_EXPECTED) begin
      $display("FAIL dco_word %0d after DCO_INIT was written, expected %0d", dco_word,
               DCO_EXPECTED);
      errors = errors + 1;
    end

    for (cycle = 0; cycle < CHECK_CLKS; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("m_axis_tvalid", {{(DATA_W - 1) {1'b0}}, m_axis_tvalid});
      check_known("m_axis_tdata", {{(DATA_W - AG_TDATA_W) {1'b0}}, m_axis_tdata});
      check_known("m_axis_tuser", {{(DATA_W - AG_TUSER_W) {1'b0}}, m_axis_tuser});
      check_known("pready", {{(DATA_W - 1) {1'b0}}, pready});
      check_known("pslverr", {{(DATA_W - 1) {1'b0}}, pslverr});
      check_known("prdata", prdata);
      check_known("irq", {{(DATA_W - 1) {1'b0}}, irq});
      check_known("adc_en", {{(DATA_W - 1) {1'b0}}, adc_en});
      check_known("dco_word", {{(DATA_W - AG_DCO_W) {1'b0}}, dco_word});
    end

    if (errors == 0) $display("PASS gate reset: control outputs known for %0d cycles", CHECK_CLKS);
    else $display("FAIL gate reset: %0d errors", errors);
    $finish;
  end

endmodule
