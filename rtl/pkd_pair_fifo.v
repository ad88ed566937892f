// ============================================================================
// pkd_pair_fifo.v : FIFO with two entries per one-port RAM word
// ============================================================================
`include "pkd_defines.vh"

module pkd_pair_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    // At most 7, the range of m_count
    parameter QUEUE = 5
) (
    input wire clk,
    input wire aresetn,
    input wire flush,

    // Entry in
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,

    // Queue of the oldest entries, entry 0 first
    output wire [QUEUE*WIDTH-1:0] m_queue,
    output wire [            2:0] m_count,
    input  wire [            1:0] pop,

    // Entries accepted and not popped, and entries not yet read from RAM
    output wire [$clog2(DEPTH):0] occupancy,
    output wire [$clog2(DEPTH):0] unread
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam PTR_W = $clog2(DEPTH) + 1;
  localparam WORDS = DEPTH / 2;
  localparam WORD_ADDR_W = $clog2(WORDS);
  localparam WORD_W = 2 * WIDTH;
  localparam COUNT_W = 3;
  localparam SLOT_W = COUNT_W + 1;
  localparam [COUNT_W-1:0] READ_LIMIT = QUEUE - 2;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg                    phase_reg;
  reg  [      PTR_W-1:0] accept_ptr_reg;
  reg  [      PTR_W-1:0] accept_ptr_next;
  reg  [      PTR_W-1:0] commit_ptr_reg;
  reg  [      PTR_W-1:0] commit_ptr_next;
  reg  [      PTR_W-1:0] fetch_ptr_reg;
  reg  [      PTR_W-1:0] fetch_ptr_next;
  reg  [      PTR_W-1:0] pop_ptr_reg;
  reg  [      PTR_W-1:0] pop_ptr_next;

  reg  [      WIDTH-1:0] hold_reg;
  reg  [      WIDTH-1:0] hold_next;
  reg                    hold_valid_reg;
  reg                    hold_valid_next;
  reg                    hold_written_reg;
  reg                    hold_written_next;
  reg  [     WORD_W-1:0] pend_reg;
  reg  [     WORD_W-1:0] pend_next;
  reg                    pend_valid_reg;
  reg                    pend_valid_next;
  reg  [      PTR_W-1:0] pend_end_reg;
  reg  [      PTR_W-1:0] pend_end_next;
  reg  [WORD_ADDR_W-1:0] pend_word_reg;
  reg  [WORD_ADDR_W-1:0] pend_word_next;

  reg                    read_valid_reg;
  reg                    read_valid_next;
  reg                    read_slot_reg;
  reg                    read_slot_next;
  reg                    read_pair_reg;
  reg                    read_pair_next;

  reg  [      WIDTH-1:0] queue_reg         [0:QUEUE-1];
  reg  [      WIDTH-1:0] queue_next        [0:QUEUE-1];
  reg  [    COUNT_W-1:0] count_reg;
  reg  [    COUNT_W-1:0] count_next;

  // ==========================================================================
  // RAM
  // ==========================================================================
  reg                    ram_ce;
  reg                    ram_we;
  reg  [WORD_ADDR_W-1:0] ram_addr;
  reg  [     WORD_W-1:0] ram_wdata;
  wire [     WORD_W-1:0] ram_rdata;

  pkd_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================
  wire write_phase = !phase_reg;
  wire read_phase = phase_reg;
  wire [PTR_W-1:0] unread_count = accept_ptr_reg - fetch_ptr_reg;
  wire [PTR_W-1:0] readable = commit_ptr_reg - fetch_ptr_reg;
  wire accept = s_valid && !flush;
  wire write_pair = write_phase && pend_valid_reg;
  wire write_half = write_phase && !pend_valid_reg && hold_valid_reg && !hold_written_reg;

  // ==========================================================================
  // Read side
  // ==========================================================================
  wire             read_issue = read_phase && !flush && (readable != {PTR_W{1'b0}}) &&
                   (count_reg <= READ_LIMIT);
  wire read_two = !fetch_ptr_reg[0] && (readable > {{(PTR_W - 1) {1'b0}}, 1'b1});
  wire [COUNT_W-1:0] push_count = !read_valid_reg ? 3'd0 : (read_pair_reg ? 3'd2 : 3'd1);
  wire [WIDTH-1:0] push_first = read_slot_reg ? ram_rdata[WORD_W-1:WIDTH] : ram_rdata[WIDTH-1:0];
  wire [WIDTH-1:0] push_second = ram_rdata[WORD_W-1:WIDTH];
  wire [COUNT_W-1:0] keep_count = count_reg - {1'b0, pop};

  // Zero entries past the end keep every shifted index in range
  wire [WIDTH-1:0] queue_shift[0:QUEUE+2];
  reg [SLOT_W-1:0] queue_slot;
  integer index;

  genvar position;
  generate
    for (position = 0; position < QUEUE + 3; position = position + 1) begin : g_shift
      if (position < QUEUE) begin : g_entry
        assign queue_shift[position] = queue_reg[position];
      end else begin : g_pad
        assign queue_shift[position] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  always @* begin
    accept_ptr_next   = accept_ptr_reg;
    commit_ptr_next   = commit_ptr_reg;
    fetch_ptr_next    = fetch_ptr_reg;
    pop_ptr_next      = pop_ptr_reg + {{(PTR_W - 2) {1'b0}}, pop};
    hold_next         = hold_reg;
    hold_valid_next   = hold_valid_reg;
    hold_written_next = hold_written_reg;
    pend_next         = pend_reg;
    pend_valid_next   = pend_valid_reg;
    pend_end_next     = pend_end_reg;
    pend_word_next    = pend_word_reg;
    read_valid_next   = 1'b0;
    read_slot_next    = read_slot_reg;
    read_pair_next    = read_pair_reg;
    ram_ce            = 1'b0;
    ram_we            = 1'b0;
    ram_addr          = fetch_ptr_reg[WORD_ADDR_W:1];
    ram_wdata         = pend_reg;

    // RAM write in even phases
    if (write_pair) begin
      ram_ce          = 1'b1;
      ram_we          = 1'b1;
      ram_addr        = pend_word_reg;
      ram_wdata       = pend_reg;
      commit_ptr_next = pend_end_reg;
      pend_valid_next = 1'b0;
    end else if (write_half) begin
      ram_ce            = 1'b1;
      ram_we            = 1'b1;
      ram_addr          = accept_ptr_reg[WORD_ADDR_W:1];
      ram_wdata         = {{WIDTH{1'b0}}, hold_reg};
      commit_ptr_next   = accept_ptr_reg;
      hold_written_next = 1'b1;
    end

    // RAM read in odd phases
    if (read_issue) begin
      ram_ce          = 1'b1;
      ram_addr        = fetch_ptr_reg[WORD_ADDR_W:1];
      read_valid_next = 1'b1;
      read_slot_next  = fetch_ptr_reg[0];
      read_pair_next  = read_two;
      fetch_ptr_next  = fetch_ptr_reg + {{(PTR_W - 2) {1'b0}}, read_two, !read_two};
    end

    // Accept into the holding register or complete a pair
    if (accept) begin
      accept_ptr_next = accept_ptr_reg + 1'b1;
      if (!accept_ptr_reg[0]) begin
        hold_next         = s_data;
        hold_valid_next   = 1'b1;
        hold_written_next = 1'b0;
      end else begin
        pend_next       = {s_data, hold_reg};
        pend_valid_next = 1'b1;
        pend_end_next   = accept_ptr_reg + 1'b1;
        pend_word_next  = accept_ptr_reg[WORD_ADDR_W:1];
        hold_valid_next = 1'b0;
      end
    end

    // Queue, popped at the front and filled at the back
    count_next = keep_count + push_count;
    for (index = 0; index < QUEUE; index = index + 1) begin
      // One bit wider than the count, as slot 6 with a pop of two would wrap
      queue_slot = index[SLOT_W-1:0];
      if (queue_slot + {2'b00, pop} < {1'b0, count_reg}) begin
        queue_next[index] = queue_shift[index+{{30{1'b0}}, pop}];
      end else if (queue_slot == {1'b0, keep_count}) begin
        queue_next[index] = push_first;
      end else begin
        queue_next[index] = push_second;
      end
    end

    if (flush) begin
      accept_ptr_next = {PTR_W{1'b0}};
      commit_ptr_next = {PTR_W{1'b0}};
      fetch_ptr_next  = {PTR_W{1'b0}};
      pop_ptr_next    = {PTR_W{1'b0}};
      hold_valid_next = 1'b0;
      pend_valid_next = 1'b0;
      read_valid_next = 1'b0;
      count_next      = {COUNT_W{1'b0}};
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!aresetn) begin
      phase_reg        <= 1'b0;
      accept_ptr_reg   <= {PTR_W{1'b0}};
      commit_ptr_reg   <= {PTR_W{1'b0}};
      fetch_ptr_reg    <= {PTR_W{1'b0}};
      pop_ptr_reg      <= {PTR_W{1'b0}};
      hold_valid_reg   <= 1'b0;
      hold_written_reg <= 1'b0;
      pend_valid_reg   <= 1'b0;
      read_valid_reg   <= 1'b0;
      count_reg        <= {COUNT_W{1'b0}};
    end else begin
      phase_reg        <= !phase_reg;
      accept_ptr_reg   <= accept_ptr_next;
      commit_ptr_reg   <= commit_ptr_next;
      fetch_ptr_reg    <= fetch_ptr_next;
      pop_ptr_reg      <= pop_ptr_next;
      hold_valid_reg   <= hold_valid_next;
      hold_written_reg <= hold_written_next;
      pend_valid_reg   <= pend_valid_next;
      read_valid_reg   <= read_valid_next;
      count_reg        <= count_next;
    end
  end

  always @(posedge clk) begin
    hold_reg      <= hold_next;
    pend_reg      <= pend_next;
    pend_end_reg  <= pend_end_next;
    pend_word_reg <= pend_word_next;
    read_slot_reg <= read_slot_next;
    read_pair_reg <= read_pair_next;
    for (index = 0; index < QUEUE; index = index + 1) begin
      queue_reg[index] <= queue_next[index];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  genvar slot;
  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_queue
      assign m_queue[slot*WIDTH+:WIDTH] = queue_reg[slot];
    end
  endgenerate

  assign m_count   = count_reg;
  assign occupancy = accept_ptr_reg - pop_ptr_reg;
  assign unread    = unread_count;

endmodule
