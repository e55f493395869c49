// States of the calibration engine, shared with its checker and proof.
localparam [3:0] ST_IDLE = 4'd0;
localparam [3:0] ST_SEEK = 4'd1;
localparam [3:0] ST_READY = 4'd2;  // wait for a pulse from before the run
localparam [3:0] ST_STEP = 4'd3;  // configure the link and request a pulse
localparam [3:0] ST_BUSY = 4'd4;  // wait for ALIGN_BUSY to clear
localparam [3:0] ST_BCR = 4'd5;  // wait for the BCID latch
localparam [3:0] ST_AGE = 4'd6;
localparam [3:0] ST_JUDGE = 4'd7;
localparam [3:0] ST_OBSERVE = 4'd8;
localparam [3:0] ST_SCAN = 4'd9;
localparam [3:0] ST_RESULT = 4'd10;
localparam [3:0] ST_FINAL = 4'd11;  // wait for the final pulse
localparam [3:0] ST_RESTORE = 4'd12;  // write the saved fields back and request a pulse
localparam [3:0] ST_RESTORE_WAIT = 4'd13;  // wait for the restore pulse
localparam [3:0] ST_LINK_END = 4'd14;
localparam [3:0] ST_END = 4'd15;
