// RAM macro choice

package tmq_ram_pkg;

  // Longest macro list of any wrapper
  localparam int unsigned MACRO_SLOTS = 9;

  typedef int unsigned macro_list_t[MACRO_SLOTS];

  // The macro choice runs at elaboration only, so it never shows as covered.
  // verilator coverage_off
  function automatic int unsigned tiles(int unsigned depth, int unsigned width,
                                        int unsigned macro_depth, int unsigned macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Pick the macro with the fewest tiles, then the smallest area
  function automatic int unsigned pick_macro(int unsigned depth, int unsigned width,
                                             int unsigned macros, macro_list_t macro_depth,
                                             macro_list_t macro_width, macro_list_t macro_area);
    int unsigned best;
    int unsigned best_tiles;
    int unsigned best_area;
    best = 0;
    best_tiles = tiles(depth, width, macro_depth[0], macro_width[0]);
    best_area = best_tiles * macro_area[0];
    for (int unsigned index = 1; index < macros; index++) begin
      int unsigned count;
      count = tiles(depth, width, macro_depth[index], macro_width[index]);
      if (count < best_tiles || (count == best_tiles && count * macro_area[index] < best_area)) begin
        best = index;
        best_tiles = count;
        best_area = count * macro_area[index];
      end
    end
    return best;
  endfunction
  // verilator coverage_on

endpackage
