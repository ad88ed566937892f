// ============================================================================
// pkd_rx_reset_gls.sv : netlist reset check from unknown state
// ============================================================================

module pkd_rx_reset_gls #(
    parameter LANES = 4
);

  localparam TUSER_W        = 40;
  localparam APB_ADDR_W     = 12;
  localparam APB_DATA_W     = 32;
  localparam CLOCK_HALF_NS  = 1.5;
  localparam RESET_CYCLES   = 16;
  localparam WATCH_CYCLES   = 64;
  localparam APB_WAIT_LIMIT = 16;
  localparam BUILD_OFFSET   = 12'h000;

  reg                      clk;
  reg                      aresetn;
  reg                      presetn;
  reg  [64*LANES-1:0]      s_axis_tdata;
  reg                      s_axis_tvalid;
  wire                     s_axis_tready;
  wire [80*LANES-1:0]      m_axis_tdata;
  wire [TUSER_W-1:0]       m_axis_tuser;
  wire                     m_axis_tlast;
  wire                     m_axis_tvalid;
  reg                      m_axis_tready;
  reg                      psel;
  reg                      penable;
  reg                      pwrite;
  reg  [APB_ADDR_W-1:0]    paddr;
  reg  [APB_DATA_W-1:0]    pwdata;
  reg  [3:0]               pstrb;
  reg  [2:0]               pprot;
  wire [APB_DATA_W-1:0]    prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;

  integer                  unknown_count;
  integer                  cycle;
  bit                      skip_reset;

  // The netlist has its lane count built in, so no parameter is passed
  pkd_rx dut (
      .clk          (clk),
      .aresetn      (aresetn),
      .presetn      (presetn),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial clk = 1'b0;
  always #(CLOCK_HALF_NS) clk = ~clk;

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Checked just before each rising edge, where a sampling register would
  // see them
  task automatic check_controls(input string phase);
    if ($isunknown(s_axis_tready)) report_unknown(phase, "s_axis_tready", s_axis_tready);
    if ($isunknown(m_axis_tvalid)) report_unknown(phase, "m_axis_tvalid", m_axis_tvalid);
    if ($isunknown(m_axis_tlast)) report_unknown(phase, "m_axis_tlast", m_axis_tlast);
    if ($isunknown(m_axis_tuser)) report_unknown(phase, "m_axis_tuser", m_axis_tuser);
    if ($isunknown(pready)) report_unknown(phase, "pready", pready);
    if ($isunknown(pslverr)) report_unknown(phase, "pslverr", pslverr);
    if ($isunknown(irq)) report_unknown(phase, "irq", irq);
  endtask

  task automatic report_unknown(input string phase, input string name, input logic [TUSER_W-1:0] value);
    unknown_count = unknown_count + 1;
    if (unknown_count <= 20) begin
      $error("%s, cycle %0d: %s is %b", phase, cycle, name, value);
    end
  endtask

  task automatic wait_cycle();
    @(negedge clk);
    cycle = cycle + 1;
  endtask

  // ==========================================================================
  // APB read
  // ==========================================================================
  task automatic apb_read(input logic [APB_ADDR_W-1:0] address);
    integer waited;

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = address;
    wait_cycle();
    check_controls("APB setup");

    penable = 1'b1;
    waited  = 0;
    wait_cycle();
    check_controls("APB access");
    while (pready !== 1'b1 && waited < APB_WAIT_LIMIT) begin
      waited = waited + 1;
      wait_cycle();
      check_controls("APB access");
    end

    if (pready !== 1'b1) begin
      $error("read of 0x%03h: no ready within %0d cycles", address, APB_WAIT_LIMIT);
      unknown_count = unknown_count + 1;
    end else if ($isunknown(prdata)) begin
      $error("read of 0x%03h: prdata is %h", address, prdata);
      unknown_count = unknown_count + 1;
    end else begin
      $display("read of 0x%03h: 0x%08h, pslverr %b", address, prdata, pslverr);
    end

    psel    = 1'b0;
    penable = 1'b0;
    wait_cycle();
    check_controls("APB idle");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    unknown_count = 0;
    cycle         = 0;
    skip_reset    = $test$plusargs("skip_reset");

    s_axis_tdata  = '0;
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;

    // Reset held with idle inputs. The plusarg leaves it out, to show that
    // the check fails on a netlist that never leaves X.
    aresetn = skip_reset ? 1'b1 : 1'b0;
    presetn = skip_reset ? 1'b1 : 1'b0;
    repeat (RESET_CYCLES) wait_cycle();

    aresetn = 1'b1;
    presetn = 1'b1;

    // Idle after release
    repeat (WATCH_CYCLES) begin
      wait_cycle();
      check_controls("after release");
    end

    // One read of a constant register, with the APB outputs checked through
    // the access
    apb_read(BUILD_OFFSET);

    if (unknown_count != 0) begin
      $error("%0d unknown control outputs after reset", unknown_count);
    end else begin
      $display("every control output known over %0d cycles after reset", cycle - RESET_CYCLES);
    end
    $display("reset check done");
    $finish;
  end

endmodule
