// Assertions on the AXI4-Stream readout port: a waiting beat is held and the port is idle in reset.
module smp_axis_chk #(
    parameter int DATA_W = 64
) (
    input logic              clk_sys,
    input logic              rst_sys_n,
    input logic [DATA_W-1:0] ro_tdata,
    input logic              ro_tvalid,
    input logic              ro_tready,
    input logic              ro_tlast
);

  // WAITING BEAT
  logic              waiting_q;
  logic [DATA_W-1:0] data_q;
  logic              last_q;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      waiting_q <= 1'b0;
      data_q <= '0;
      last_q <= 1'b0;
    end else begin
      waiting_q <= ro_tvalid && !ro_tready;
      data_q <= ro_tdata;
      last_q <= ro_tlast;
    end
  end

  // The properties use the registered copy instead of $past, so that a beat offered in the
  // cycle of the reset release is not compared with data from inside the reset.
  a_valid_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) waiting_q |-> ro_tvalid)
  else $error("ro_tvalid dropped while a beat was waiting");

  a_data_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) waiting_q |-> ro_tdata == data_q)
  else $error("ro_tdata changed while a beat was waiting");

  a_last_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) waiting_q |-> ro_tlast == last_q)
  else $error("ro_tlast changed while a beat was waiting");

  // IDLE IN RESET
  a_idle_in_reset :
  assert property (@(negedge clk_sys) !rst_sys_n |-> !ro_tvalid)
  else $error("ro_tvalid high in reset");

  c_stall : cover property (@(posedge clk_sys) disable iff (!rst_sys_n) waiting_q && ro_tvalid);

endmodule
