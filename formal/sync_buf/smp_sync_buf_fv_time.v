module smp_sync_buf_fv_time (
    output reg [6:0] sys_time,
    output reg [2:0] xing_age,
    output reg [2:0] xing_count,
    output [6:0] lnk_shift,
    output [2:0] delay,
    output [3:0] n_read,
    output meta
);

  // This module is read by the native Yosys frontend, because read_slang
  // ignores the gclk and anyconst attributes.
  (* gclk *) wire formal_clk;
  (* anyconst *) reg [6:0] lnk_shift_hold;
  (* anyconst *) reg [2:0] delay_hold;
  (* anyconst *) reg [3:0] n_read_hold;
  (* anyconst *) reg meta_hold;

  initial begin
    sys_time   = 7'd0;
    xing_age   = 3'd0;
    xing_count = 3'd0;
  end

  always @(posedge formal_clk) begin
    sys_time <= (sys_time == 7'd87) ? 7'd0 : sys_time + 7'd1;
    if (sys_time == 7'd87) begin
      if (xing_age != 3'd7) xing_age <= xing_age + 3'd1;
      xing_count <= xing_count + 3'd1;
    end
  end

  assign lnk_shift = lnk_shift_hold;
  assign delay = delay_hold;
  assign n_read = n_read_hold;
  assign meta = meta_hold;

endmodule
