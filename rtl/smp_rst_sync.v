// Reset synchronizer, asserted asynchronously and released after two clock edges.
module smp_rst_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  reg rst_meta_r;
  reg rst_q_r;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_meta_r <= 1'b0;
      rst_q_r <= 1'b0;
    end else begin
      rst_meta_r <= 1'b1;
      rst_q_r <= rst_meta_r;
    end
  end

  assign rst_n_out = rst_q_r;

endmodule
