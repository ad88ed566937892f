// ============================================================================
// pkd_ctrl_seq.v : acquisition sequencer
// ============================================================================
`include "pkd_defines.vh"

module pkd_ctrl_seq (
    input wire clk,
    input wire aresetn,
    input wire presetn,

    // Register controls
    input wire        seq_enable,
    input wire        restart_write,
    input wire [15:0] timeout_settle,
    input wire [15:0] timeout_cma,
    input wire [15:0] timeout_rde,
    input wire [15:0] timeout_fine,
    input wire [ 3:0] alias_limit,
    input wire [ 8:0] active_p,
    input wire [11:0] active_m,

    // Stream and unit status
    input wire                      eq_valid,
    input wire [`PKD_MAX_LANES-1:0] eq_lane_valid,
    input wire                      tim_lock,
    input wire                      agc_settled,
    input wire                      eq_converged,
    input wire [               1:0] sync_state,
    input wire [               3:0] sync_xy_offset,
    input wire                      freq_acq_done,
    input wire                      alias_valid,
    input wire                      alias_false,
    input wire                      alias_down,

    // Row shift through the tap window
    output wire       shift_request,
    output wire [3:0] shift_symbols,
    input  wire       shift_accept,

    // Broadcast and requests
    output wire [2:0] seq_state,
    output wire       seq_restart,
    output wire       seq_eq_restart,
    output wire       seq_out_enable,
    output wire       seq_sync_hold,
    output wire       alias_step,
    output wire       alias_step_down,

    // Status and events
    output wire        freq_done,
    output wire [ 3:0] alias_fixes,
    output wire [15:0] timer_units,
    output wire [ 9:0] frame_timeout,
    output wire        event_locked,
    output wire        event_timeout,
    output wire        event_lock_loss,
    output wire        event_alias_fix
);

  // ==========================================================================
  // States and sizes
  // ==========================================================================
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_SETTLE = 3'd0;
  localparam [STATE_W-1:0] STATE_CMA = 3'd1;
  localparam [STATE_W-1:0] STATE_RDE = 3'd2;
  localparam [STATE_W-1:0] STATE_FRAME = 3'd3;
  localparam [STATE_W-1:0] STATE_FINE = 3'd4;
  localparam [STATE_W-1:0] STATE_LOCKED = 3'd5;
  localparam [STATE_W-1:0] STATE_MANUAL = 3'd7;

  localparam [1:0] SYNC_HUNT = 2'd0;
  localparam [1:0] SYNC_LOCK = 2'd2;

  localparam BEAT_W = 5;
  localparam PRESCALE_W = 8;
  localparam UNITS_W = 16;
  localparam [UNITS_W-1:0] UNITS_MAX = {UNITS_W{1'b1}};
  localparam LENGTH_W = 21;
  localparam FRAME_UNITS_W = LENGTH_W - 7;
  localparam [FRAME_UNITS_W-1:0] FRAME_MARGIN = 16;
  localparam FIXES_W = 4;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [      STATE_W-1:0] state_reg;
  reg [      STATE_W-1:0] state_next;
  reg [       BEAT_W-1:0] beat_symbols_reg;
  reg [       BEAT_W-1:0] beat_symbols_next;
  reg [   PRESCALE_W-1:0] prescale_reg;
  reg [   PRESCALE_W-1:0] prescale_next;
  reg [      UNITS_W-1:0] units_reg;
  reg [      UNITS_W-1:0] units_next;
  reg [              1:0] sync_prev_reg;
  reg                     freq_done_reg;
  reg                     freq_done_next;
  reg                     shift_request_reg;
  reg                     shift_request_next;
  reg [              3:0] shift_symbols_reg;
  reg [              3:0] shift_symbols_next;
  reg [      FIXES_W-1:0] fixes_reg;
  reg [      FIXES_W-1:0] fixes_next;
  reg                     alias_step_reg;
  reg                     alias_step_next;
  reg                     step_down_reg;
  reg                     step_down_next;
  reg                     restart_reg;
  reg                     eq_restart_reg;
  reg                     restart_after_reg;
  reg                     locked_event_reg;
  reg                     timeout_event_reg;
  reg                     lock_loss_event_reg;
  reg                     alias_fix_event_reg;
  reg [     LENGTH_W-1:0] length_reg;
  reg [FRAME_UNITS_W-1:0] frame_units_reg;

  // ==========================================================================
  // Symbol timer
  // ==========================================================================
  // Lanes of a beat, added as a tree of pairs
  function [BEAT_W-1:0] lane_count;
    input [`PKD_MAX_LANES-1:0] lanes;
    reg     [1:0] pairs [0:7];
    reg     [2:0] quads [0:3];
    reg     [3:0] octets[0:1];
    integer       index;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        pairs[index] = {1'b0, lanes[2*index]} + {1'b0, lanes[2*index+1]};
      end
      for (index = 0; index < 4; index = index + 1) begin
        quads[index] = {1'b0, pairs[2*index]} + {1'b0, pairs[2*index+1]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        octets[index] = {1'b0, quads[2*index]} + {1'b0, quads[2*index+1]};
      end
      lane_count = {1'b0, octets[0]} + {1'b0, octets[1]};
    end
  endfunction

  wire [PRESCALE_W:0] prescale_sum = {1'b0, prescale_reg} + {{(PRESCALE_W + 1 - BEAT_W) {1'b0}}, beat_symbols_reg};
  wire unit_done = prescale_sum[PRESCALE_W];

  // FRAME timeout, ceil(L / 128) of the active bank and a margin for the
  // training estimate, whose latency is counted in cycles and so spans
  // about 2,600 symbols at LANES = 16. The banks are driven through aresetn,
  // so these two stages need no reset of their own.
  always @(posedge clk) begin
    length_reg      <= active_m * active_p;
    frame_units_reg <= length_reg[LENGTH_W-1:7] + {{(FRAME_UNITS_W - 1) {1'b0}}, |length_reg[6:0]} +
        FRAME_MARGIN;
  end

  reg [UNITS_W-1:0] timeout;

  always @* begin
    case (state_reg)
      STATE_SETTLE: timeout = timeout_settle;
      STATE_CMA:    timeout = timeout_cma;
      STATE_RDE:    timeout = timeout_rde;
      STATE_FRAME:  timeout = {{(UNITS_W - FRAME_UNITS_W) {1'b0}}, frame_units_reg};
      STATE_FINE:   timeout = timeout_fine;
      default:      timeout = {UNITS_W{1'b0}};
    endcase
  end

  wire expired = (timeout != {UNITS_W{1'b0}}) && (units_reg >= timeout);

  // ==========================================================================
  // Conditions
  // ==========================================================================
  wire training_found = (sync_state != SYNC_HUNT) || (sync_xy_offset != 4'd0);
  wire offset_event = (sync_state == SYNC_HUNT) && (sync_xy_offset != 4'd0);
  wire falls_to_hunt = (sync_state == SYNC_HUNT) && (sync_prev_reg != SYNC_HUNT);
  wire frame_held = (state_reg == STATE_FRAME) || (state_reg == STATE_FINE) ||
      (state_reg == STATE_LOCKED);
  wire verdict = alias_valid && !alias_step_reg &&
      ((state_reg == STATE_FINE) || (state_reg == STATE_LOCKED));
  wire fixes_spent = (fixes_reg >= alias_limit);
  wire [FIXES_W-1:0] next_fix = fixes_reg + 1'b1;

  // A restart clears the timing loop and the convergence measure only after
  // its pulse, so tim_lock and eq_converged are ignored while they still
  // show the state from before it.
  wire front_settled = tim_lock && agc_settled && !restart_reg;
  wire cma_converged = eq_converged && !restart_reg && !eq_restart_reg && !restart_after_reg;

  // ==========================================================================
  // Next state
  // ==========================================================================
  reg restart;
  reg eq_restart;
  reg timed_out;
  reg fix;
  reg shift_start;

  always @* begin
    state_next  = state_reg;
    restart     = 1'b0;
    eq_restart  = 1'b0;
    timed_out   = 1'b0;
    fix         = 1'b0;
    shift_start = 1'b0;

    if (!seq_enable) begin
      state_next = STATE_MANUAL;
    end else if (restart_write) begin
      state_next = STATE_SETTLE;
      restart    = 1'b1;
    end else if (frame_held && falls_to_hunt) begin
      state_next = STATE_RDE;
    end else if (verdict && alias_false) begin
      if (fixes_spent) begin
        state_next = STATE_SETTLE;
        restart    = 1'b1;
        timed_out  = 1'b1;
      end else begin
        state_next = STATE_FINE;
        fix        = 1'b1;
      end
    end else if (verdict && (state_reg == STATE_FINE)) begin
      state_next = STATE_LOCKED;
    end else begin
      // Progress
      case (state_reg)
        STATE_MANUAL: state_next = STATE_SETTLE;
        STATE_SETTLE: begin
          if (front_settled) begin
            state_next = STATE_CMA;
          end
        end
        STATE_CMA: begin
          if (cma_converged) begin
            state_next = STATE_RDE;
          end
        end
        STATE_RDE: begin
          if (training_found) begin
            state_next  = STATE_FRAME;
            shift_start = offset_event;
          end
        end
        STATE_FRAME: begin
          if ((sync_state == SYNC_LOCK) && freq_done_reg && !shift_request_reg) begin
            state_next = STATE_FINE;
          end
        end
        default:      ;
      endcase

      // Timeout, only when nothing else moved the state. CMA and RDE go
      // back to CMA with the taps reset and keep the loops.
      if ((state_next == state_reg) && expired) begin
        timed_out = 1'b1;
        if ((state_reg == STATE_CMA) || (state_reg == STATE_RDE)) begin
          state_next = STATE_CMA;
          eq_restart = 1'b1;
        end else begin
          state_next = STATE_SETTLE;
          restart    = 1'b1;
        end
      end
    end
  end

  wire leaving = (state_next != state_reg);
  wire timer_clear = leaving || restart || eq_restart || fix || (state_next == STATE_MANUAL);
  wire quiet = restart || (state_reg == STATE_MANUAL) || (state_next == STATE_MANUAL);

  always @* begin
    // Timer
    if (timer_clear) begin
      beat_symbols_next = {BEAT_W{1'b0}};
      prescale_next     = {PRESCALE_W{1'b0}};
      units_next        = {UNITS_W{1'b0}};
    end else begin
      beat_symbols_next = eq_valid ? lane_count(eq_lane_valid) : {BEAT_W{1'b0}};
      prescale_next     = prescale_sum[PRESCALE_W-1:0];
      units_next        = (unit_done && (units_reg != UNITS_MAX)) ? units_reg + 1'b1 : units_reg;
    end

    // Frequency acquired since frame sync left hunt
    if (quiet) begin
      freq_done_next = 1'b0;
    end else if (freq_acq_done) begin
      freq_done_next = 1'b1;
    end else if (sync_state == SYNC_HUNT) begin
      freq_done_next = 1'b0;
    end else begin
      freq_done_next = freq_done_reg;
    end

    // X/Y row shift
    shift_request_next = shift_request_reg && !shift_accept;
    shift_symbols_next = shift_symbols_reg;
    if (shift_start) begin
      shift_request_next = 1'b1;
      shift_symbols_next = sync_xy_offset;
    end else if (leaving) begin
      shift_request_next = 1'b0;
    end

    // Alias fix
    fixes_next      = fixes_reg;
    alias_step_next = 1'b0;
    step_down_next  = step_down_reg;
    if (quiet || ((state_reg == STATE_FRAME) && (state_next == STATE_FINE))) begin
      fixes_next = {FIXES_W{1'b0}};
    end
    if (fix) begin
      fixes_next      = next_fix;
      alias_step_next = 1'b1;
      step_down_next  = alias_down;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (!presetn || !aresetn) begin
      state_reg           <= (presetn && seq_enable) ? STATE_SETTLE : STATE_MANUAL;
      beat_symbols_reg    <= {BEAT_W{1'b0}};
      prescale_reg        <= {PRESCALE_W{1'b0}};
      units_reg           <= {UNITS_W{1'b0}};
      sync_prev_reg       <= SYNC_HUNT;
      freq_done_reg       <= 1'b0;
      shift_request_reg   <= 1'b0;
      shift_symbols_reg   <= 4'd0;
      fixes_reg           <= {FIXES_W{1'b0}};
      alias_step_reg      <= 1'b0;
      step_down_reg       <= 1'b0;
      restart_reg         <= 1'b0;
      eq_restart_reg      <= 1'b0;
      restart_after_reg   <= 1'b0;
      locked_event_reg    <= 1'b0;
      timeout_event_reg   <= 1'b0;
      lock_loss_event_reg <= 1'b0;
      alias_fix_event_reg <= 1'b0;
    end else begin
      state_reg           <= state_next;
      beat_symbols_reg    <= beat_symbols_next;
      prescale_reg        <= prescale_next;
      units_reg           <= units_next;
      sync_prev_reg       <= sync_state;
      freq_done_reg       <= freq_done_next;
      shift_request_reg   <= shift_request_next;
      shift_symbols_reg   <= shift_symbols_next;
      fixes_reg           <= fixes_next;
      alias_step_reg      <= alias_step_next;
      step_down_reg       <= step_down_next;
      restart_reg         <= restart;
      eq_restart_reg      <= eq_restart;
      restart_after_reg   <= restart_reg || eq_restart_reg;
      locked_event_reg    <= (state_next == STATE_LOCKED) && (state_reg != STATE_LOCKED);
      timeout_event_reg   <= timed_out;
      lock_loss_event_reg <= (state_reg == STATE_LOCKED) && (state_next != STATE_LOCKED);
      alias_fix_event_reg <= fix;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign seq_state = state_reg;
  assign seq_restart = restart_reg;
  assign seq_eq_restart = eq_restart_reg;
  assign seq_out_enable  = (state_reg == STATE_MANUAL) ? (sync_state == SYNC_LOCK) :
      (state_reg == STATE_LOCKED);
  assign seq_sync_hold = (state_reg == STATE_SETTLE) || (state_reg == STATE_CMA);
  assign alias_step = alias_step_reg;
  assign alias_step_down = step_down_reg;
  assign shift_request = shift_request_reg;
  assign shift_symbols = shift_symbols_reg;

  assign freq_done = freq_done_reg;
  assign alias_fixes = fixes_reg;
  assign timer_units = units_reg;
  assign frame_timeout = frame_units_reg[9:0];
  assign event_locked = locked_event_reg;
  assign event_timeout = timeout_event_reg;
  assign event_lock_loss = lock_loss_event_reg;
  assign event_alias_fix = alias_fix_event_reg;

endmodule
