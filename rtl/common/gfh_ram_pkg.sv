// Macro shape selection of the RAM wrappers.
package gfh_ram_pkg;

  localparam int unsigned NSHAPE = 3;  // macro shapes offered to each wrapper

  typedef int unsigned shape_list_t[NSHAPE];

  // Take the shape that needs the least macro area, then the one with fewer macros.
  function automatic int unsigned pick_shape(
      input int unsigned depth, input int unsigned width, input shape_list_t shape_depth,
      input shape_list_t shape_width, input shape_list_t shape_area);
    longint unsigned best_area = 0;
    int unsigned best_count = 0;
    int unsigned best = 0;
    for (int unsigned s = 0; s < NSHAPE; s++) begin
      int unsigned count;
      longint unsigned area;
      count = ((depth + shape_depth[s] - 1) / shape_depth[s]) *
          ((width + shape_width[s] - 1) / shape_width[s]);
      area = longint'(count) * shape_area[s];
      if (s == 0 || area < best_area || (area == best_area && count < best_count)) begin
        best_area  = area;
        best_count = count;
        best       = s;
      end
    end
    return best;
  endfunction

endpackage
