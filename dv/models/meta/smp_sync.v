`timescale 1ps / 1fs
// Simulation model of smp_sync whose first register resolves a late input either way.
module smp_sync #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] sync_d,
    output [WIDTH-1:0] sync_q
);

  // A bit that changed at the capturing edge or less than the window before it
  // is taken old or new at random. Zero-delay simulation puts every launch on
  // its clock edge, and the system and link edges of the test phase grid are
  // either coincident or at least 14.2 ps apart, so 20 ps catches the
  // coincident and the nearest samples. +meta_window_ps=<ps> sets another one.
  localparam real WINDOW_PS = 20.0;

  reg [WIDTH-1:0] sync_meta_r;
  reg [WIDTH-1:0] sync_q_r;

  // INPUT HISTORY AND COUNTS
  reg [WIDTH-1:0] last_d;  // value after the last change
  reg [WIDTH-1:0] before_d;  // value before it
  realtime change_time[WIDTH];
  reg [WIDTH-1:0] meta_next;
  reg [WIDTH-1:0] edge_hit;  // resolved at random at the last edge
  realtime edge_time;
  reg clk_last;
  real window_ps;
  string path;
  bit pulse_class;
  int hits;
  int took_old;
  int took_new;

  function automatic bit pick(int index, bit old_value, bit new_value);
    bit take_old;
    take_old = $urandom % 2 == 0;
    hits++;
    if (take_old) took_old++;
    else took_new++;
    if (pulse_class && old_value != new_value)
      $display(
          "meta: %0.0f %s bit %0d %s", $realtime * 1000.0, path, index, take_old ? "old" : "new"
      );
    return take_old ? old_value : new_value;
  endfunction

  // Every change of the clock, the reset or the input wakes one process, so
  // an input change in the time step of a capturing edge is seen as
  // coincident whichever of the two the simulator runs first.
  initial begin
    window_ps = WINDOW_PS;
    void'($value$plusargs("meta_window_ps=%f", window_ps));
    path = $sformatf("%m");
    pulse_class = 1'b0;
    for (int i = 0; i + 5 <= path.len(); i++) begin
      if (path.substr(i, i + 4) == "pulse") pulse_class = 1'b1;
    end
    hits = 0;
    took_old = 0;
    took_new = 0;
    last_d = sync_d;
    before_d = sync_d;
    for (int i = 0; i < WIDTH; i++) change_time[i] = -1.0e9;
    edge_time = -1.0e9;
    edge_hit  = '0;
    clk_last  = clk;
    forever begin
      @(clk or rst_n or sync_d);

      // input history, and a late change in the time step of an edge
      for (int i = 0; i < WIDTH; i++) begin
        if (sync_d[i] === last_d[i]) continue;
        if (change_time[i] != $realtime) before_d[i] = last_d[i];
        change_time[i] = $realtime;
        last_d[i] = sync_d[i];
        if (edge_time == $realtime && rst_n && !edge_hit[i]) begin
          edge_hit[i]  = 1'b1;
          meta_next[i] = pick(i, before_d[i], last_d[i]);
          sync_meta_r <= meta_next;
        end
      end

      // registers
      if (!rst_n) begin
        sync_meta_r <= RESET_VALUE;
        sync_q_r <= RESET_VALUE;
        edge_time = -1.0e9;
      end else if (clk === 1'b1 && clk_last !== 1'b1) begin
        edge_time = $realtime;
        for (int i = 0; i < WIDTH; i++) begin
          edge_hit[i]  = $realtime - change_time[i] < window_ps && before_d[i] !== last_d[i];
          meta_next[i] = edge_hit[i] ? pick(i, before_d[i], last_d[i]) : last_d[i];
        end
        sync_meta_r <= meta_next;
        sync_q_r <= sync_meta_r;
      end
      clk_last = clk;
    end
  end

  assign sync_q = sync_q_r;

  final
    if (hits != 0)
      $display("meta-count: %s hits %0d old %0d new %0d", path, hits, took_old, took_new);

endmodule
