// TX field of a sorted candidate record, shared by the output frames and the readout.
function [SMP_TX_CAND_W-1:0] smp_cand_field;
  input [SMP_REC_W-1:0] rec;
  reg [SMP_PT_W-1:0] pt;
  reg [SMP_TX_IDX_W-1:0] index;
  begin
    pt = rec[SMP_REC_PT_LSB+:SMP_PT_W];
    index = {SMP_TX_IDX_W{1'b0}};
    index[SMP_IDX_W-1:0] = ~rec[SMP_REC_IDXN_LSB+:SMP_IDX_W];
    smp_cand_field = {SMP_TX_CAND_W{1'b0}};
    if (|pt) begin
      smp_cand_field[SMP_ROI_LSB+:SMP_ROI_W] = rec[SMP_REC_ROI_LSB+:SMP_ROI_W];
      smp_cand_field[SMP_PT_LSB+:SMP_PT_W] = pt;
      smp_cand_field[SMP_CFLAGS_LSB+:SMP_CFLAGS_W] = rec[SMP_REC_FLAGS_LSB+:SMP_CFLAGS_W];
      smp_cand_field[SMP_TX_IDX_LSB+:SMP_TX_IDX_W] = index;
      smp_cand_field[SMP_TX_NOT_ISO] = rec[SMP_REC_NOT_ISO];
    end
  end
endfunction
