// Assertions on the APB4 port of the register file: phases, stable transfer and wait states.
module smp_apb_chk #(
    parameter int ADDR_W = 16,
    parameter int RELEASE_EDGES = 0  // reset synchronizer stages between rst_sys_n and the slave
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic [ADDR_W-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [31:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr
);

  // RESET SEEN BY THE SLAVE
  // Bound on the ports of the top, the register file leaves reset
  // RELEASE_EDGES clock edges after rst_sys_n rises. The checker counts
  // those edges itself rather than looking at the synchronizer.
  logic slave_rst_n;

  if (RELEASE_EDGES == 0) begin : g_direct
    assign slave_rst_n = rst_sys_n;
  end else begin : g_release
    logic [RELEASE_EDGES-1:0] release_q;

    always_ff @(posedge clk_sys or negedge rst_sys_n) begin
      if (!rst_sys_n) release_q <= '0;
      else release_q <= RELEASE_EDGES'({release_q, 1'b1});
    end

    assign slave_rst_n = release_q[RELEASE_EDGES-1];
  end

  // TRANSFER TRACKING
  // setup_seen marks a transfer whose setup phase was sampled out of reset.
  // Such a transfer has one wait state. One whose setup phase fell into reset
  // has two, counted from the release.
  logic setup_seen;
  int   waits;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n || !slave_rst_n) begin
      setup_seen <= 1'b0;
      waits <= 0;
    end else if (apb_psel && !apb_penable) begin
      setup_seen <= 1'b1;
      waits <= 0;
    end else if (apb_psel && apb_penable) begin
      if (apb_pready) begin
        setup_seen <= 1'b0;
        waits <= 0;
      end else begin
        waits <= waits + 1;
      end
    end
  end

  // A read of the rate counter window or of the spy memory window has one
  // wait state more than any other transfer, because it is read from a
  // memory first.
  wire spy_window = apb_paddr >= ADDR_W'(16'h8000) && apb_paddr < ADDR_W'(16'h9000);
  wire long_read = !apb_pwrite && (apb_paddr >= ADDR_W'(16'h6400) && apb_paddr < ADDR_W'(16'h7000) ||
      spy_window);
  int extra_wait;

  assign extra_wait = long_read ? 1 : 0;

  // SLAVE OUTPUTS
  a_ready_in_access :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n)
    apb_pready |-> apb_psel && apb_penable);

  a_error_with_ready :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n)
    apb_pslverr |-> apb_pready && apb_psel && apb_penable);

  a_error_on_write :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n)
    apb_pslverr |-> apb_pwrite || spy_window);

  // A register behind a reset synchronizer whose output starts low sees no
  // reset edge at power-up, so in simulation it keeps its random start value
  // until the first clock edge in reset. The reset checks start after that
  // edge.
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(posedge clk_sys) begin
    if (!slave_rst_n) reset_applied <= 1'b1;
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk_sys) !slave_rst_n && reset_applied |-> !apb_pready && !apb_pslverr);

  always @(negedge rst_sys_n) begin
    #1;
    if (reset_applied) begin
      a_ready_drops_with_reset : assert (!rst_sys_n -> !apb_pready && !apb_pslverr);
    end
  end


  a_one_wait :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n)
    apb_psel && apb_penable && setup_seen |-> apb_pready == (waits == 1 + extra_wait));

  a_two_waits_after_reset :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n)
    apb_psel && apb_penable && !setup_seen |-> apb_pready == (waits == 2 + extra_wait));

  a_no_hang :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n)
    apb_psel && apb_penable |-> waits <= 3);

  a_ready_one_cycle :
  assert property (@(posedge clk_sys) disable iff (!slave_rst_n) apb_pready |=> !apb_pready);

  // OUTPUTS FROM REGISTERS
  // The outputs are sampled just after each rising edge and again at the
  // falling edge. Out of reset they can only differ through a combinational
  // path from an input that the master moved in between.
  logic [33:0] outputs_after_edge;
  logic out_of_reset_after_edge;

  always @(posedge clk_sys) begin
    #1;
    outputs_after_edge <= {apb_pready, apb_pslverr, apb_prdata};
    out_of_reset_after_edge <= slave_rst_n;
  end

  always @(negedge clk_sys) begin
    if (out_of_reset_after_edge && slave_rst_n) begin
      a_outputs_registered : assert ({apb_pready, apb_pslverr, apb_prdata} == outputs_after_edge);
    end
  end

  // MASTER SIDE
  a_enable_with_select :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_stable_transfer :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    apb_psel && !(apb_penable && apb_pready) |=> apb_psel && apb_penable
        && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

endmodule
