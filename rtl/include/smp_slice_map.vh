// Slice order of the candidate keys, included after smp_build.vh.

// SLICE ORDER
// Each type lists its links in link order with its four edge links moved
// to the end, and slice k takes the k-th quarter of each list. The edge
// keys then come last, when the cross-chip vetoes are known.
function integer slice_link;
  input integer first;  // first link of the type
  input integer count;  // links of the type
  input integer position;  // in the list
  integer half;
  begin
    half = count / 2;
    if (position >= count - 4) begin
      case (position - (count - 4))
        0: slice_link = first;
        1: slice_link = first + half - 1;
        2: slice_link = first + half;
        default: slice_link = first + count - 1;
      endcase
    end else if (position < half - 2) begin
      slice_link = first + 1 + position;
    end else begin
      slice_link = first + 3 + position;
    end
  end
endfunction

// Edge candidate j of a link slot, -1 for a link that is not an edge link
function integer edge_cand;
  input integer link;
  input integer slot;
  begin
    if (link == SMP_XCH_LINK_L0) edge_cand = slot;
    else if (link == SMP_XCH_LINK_L1) edge_cand = 2 + slot;
    else if (link == SMP_XCH_LINK_L2) edge_cand = 4 + slot;
    else if (link == SMP_XCH_LINK_L3) edge_cand = 8 + slot;
    else if (link == SMP_XCH_LINK_U0) edge_cand = SMP_XCH_CAND + slot;
    else if (link == SMP_XCH_LINK_U1) edge_cand = SMP_XCH_CAND + 2 + slot;
    else if (link == SMP_XCH_LINK_U2) edge_cand = SMP_XCH_CAND + 4 + slot;
    else if (link == SMP_XCH_LINK_U3) edge_cand = SMP_XCH_CAND + 8 + slot;
    else edge_cand = -1;
  end
endfunction
