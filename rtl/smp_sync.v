// Two-register synchronizer for single bits and gray-coded or quasi-static values.
module smp_sync #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] sync_d,
    output [WIDTH-1:0] sync_q
);

  // The first stage is named sync_meta_r so that the SDC can find it.
  reg [WIDTH-1:0] sync_meta_r;
  reg [WIDTH-1:0] sync_q_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_r <= RESET_VALUE;
      sync_q_r <= RESET_VALUE;
    end else begin
      sync_meta_r <= sync_d;
      sync_q_r <= sync_meta_r;
    end
  end

  assign sync_q = sync_q_r;

endmodule
