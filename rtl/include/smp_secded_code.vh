// Geometry of the extended Hamming code, included after DATA_W and HAM_W.

// Hamming bits needed for a data width
function integer smp_secded_width;
  input integer width;
  integer r;
  begin
    r = 0;
    while ((1 << r) < width + r + 1) r = r + 1;
    smp_secded_width = r;
  end
endfunction

// Data bits take the positions that are not powers of two, in increasing
// order.
function integer smp_secded_position;
  input integer index;
  integer pos;
  integer j;
  begin
    smp_secded_position = 0;
    j = 0;
    for (pos = 3; j <= index; pos = pos + 1) begin
      if ((pos & (pos - 1)) != 0) begin
        if (j == index) smp_secded_position = pos;
        j = j + 1;
      end
    end
  end
endfunction

// Data bits that feed h[row]. Row HAM_W is the overall parity folded onto the
// data: a data bit enters P once directly and once through every h it feeds,
// so only the bits at positions of even weight remain.
function [DATA_W-1:0] smp_secded_row;
  input integer row;
  integer pos;
  integer j;
  begin
    smp_secded_row = {DATA_W{1'b0}};
    j = 0;
    for (pos = 3; j < DATA_W; pos = pos + 1) begin
      if ((pos & (pos - 1)) != 0) begin
        if (row < HAM_W) smp_secded_row[j] = pos[row];
        else smp_secded_row[j] = ~^pos;
        j = j + 1;
      end
    end
  end
endfunction
