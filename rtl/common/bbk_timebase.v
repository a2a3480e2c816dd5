// Cycle, window and time-unit counters shared by every unit.
module bbk_timebase (
    clk,
    rst,
    now_cycle,
    now_window,
    now_phase,
    now_unit
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  output wire [CYCLE_W-1:0] now_cycle;
  output wire [WINDOW_W-1:0] now_window;
  output wire [2:0] now_phase;
  output wire [UNIT_W-1:0] now_unit;

  reg [CYCLE_W-1:0] cycle_reg;
  reg [WINDOW_W-1:0] window_reg;
  reg [2:0] phase_reg;
  reg [UNIT_SHIFT-1:0] unit_phase_reg;
  reg [UNIT_W-1:0] unit_reg;

  // CYCLE AND WINDOW
  always @(posedge clk) begin
    if (rst) begin
      cycle_reg  <= {CYCLE_W{1'b0}};
      window_reg <= {WINDOW_W{1'b0}};
      phase_reg  <= 3'd0;
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      if (phase_reg == WINDOW_CYCLES - 1) begin
        phase_reg  <= 3'd0;
        window_reg <= window_reg + 1'b1;
      end else begin
        phase_reg <= phase_reg + 1'b1;
      end
    end
  end

  // TIME UNITS
  always @(posedge clk) begin
    if (rst) begin
      unit_phase_reg <= {UNIT_SHIFT{1'b0}};
      unit_reg <= {UNIT_W{1'b0}};
    end else begin
      unit_phase_reg <= unit_phase_reg + 1'b1;
      if (&unit_phase_reg) begin
        unit_reg <= unit_reg + 1'b1;
      end
    end
  end

  assign now_cycle  = cycle_reg;
  assign now_window = window_reg;
  assign now_phase  = phase_reg;
  assign now_unit   = unit_reg;

endmodule
