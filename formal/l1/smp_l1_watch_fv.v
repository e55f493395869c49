// Slot watched by the progress proof, free but fixed for the whole trace.
module smp_l1_watch_fv (
    output [2:0] watch
);
  (* anyconst *) wire [2:0] pick;
  assign watch = pick;
endmodule
