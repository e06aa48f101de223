// Scheduler timers and earliest-phase codes

// A timer holds the earliest legal device time of a command, counted from phase 0 of the
// current cycle and saturated at zero. A command at phase p with spacing d loads p + d.
localparam PV_TIMER_W = 10;

// EARLIEST-PHASE CODE
// {legal in the cycle, earliest phase}
localparam PV_CODE_W  = 3;
localparam PV_CODE_OK = 2;

// Next cycle, from a timer before its step
function automatic [PV_TIMER_W-1:0] timer_step;
  input [PV_TIMER_W-1:0] value;
  begin
    if (value > PV_PHASES) begin
      timer_step = value - PV_PHASES;
    end else begin
      timer_step = {PV_TIMER_W{1'b0}};
    end
  end
endfunction

function automatic [PV_TIMER_W-1:0] timer_max;
  input [PV_TIMER_W-1:0] left;
  input [PV_TIMER_W-1:0] right;
  begin
    timer_max = (left > right) ? left : right;
  end
endfunction

// Code for the cycle the timer counts from
function automatic [PV_CODE_W-1:0] code_now;
  input [PV_TIMER_W-1:0] value;
  begin
    code_now = {(value < PV_PHASES), value[PV_PHASE_W-1:0]};
  end
endfunction

// Code for two cycles after the one the timer counts from
function automatic [PV_CODE_W-1:0] code_ahead;
  input [PV_TIMER_W-1:0] value;
  reg [PV_TIMER_W-1:0] shifted;
  begin
    if (value > 2 * PV_PHASES) begin
      shifted = value - 2 * PV_PHASES;
    end else begin
      shifted = {PV_TIMER_W{1'b0}};
    end
    code_ahead = code_now(shifted);
  end
endfunction

// Later of two codes, not legal if either is not
function automatic [PV_CODE_W-1:0] code_join;
  input [PV_CODE_W-1:0] left;
  input [PV_CODE_W-1:0] right;
  begin
    code_join[PV_CODE_OK] = left[PV_CODE_OK] & right[PV_CODE_OK];
    code_join[PV_PHASE_W-1:0] = (left[PV_PHASE_W-1:0] > right[PV_PHASE_W-1:0]) ?
        left[PV_PHASE_W-1:0] : right[PV_PHASE_W-1:0];
  end
endfunction

// Device clocks on the data bus for a burst of popcount(mask) beats
function automatic [PV_TIMER_W-1:0] burst_clocks;
  input [PV_MASK_W-1:0] mask;
  integer bit_idx;
  reg [PV_TIMER_W-1:0] beats;
  begin
    beats = {PV_TIMER_W{1'b0}};
    for (bit_idx = 0; bit_idx < PV_MASK_W; bit_idx = bit_idx + 1) begin
      beats = beats + {{(PV_TIMER_W - 1) {1'b0}}, mask[bit_idx]};
    end
    burst_clocks = (beats + 1'b1) >> 1;
  end
endfunction
