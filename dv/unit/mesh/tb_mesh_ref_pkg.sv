// ============================================================================
// tb_mesh_ref_pkg.sv : mesh unit reference, rows, seeds and events
// ============================================================================

package tb_mesh_ref_pkg;

  import fdb_pkg::*;

  localparam longint KNOT_LIMIT = 64'sd1 << 20;
  localparam int RING_ROWS = MESH_ROWS + 4;

  function automatic int pace_slack();
    int wide;
    wide = ((BAND > 16) ? BAND : 16) - 8;
    return (BAND - 1 < wide) ? BAND - 1 : wide;
  endfunction

  function automatic longint saturate(int word);
    if (longint'(word) < -KNOT_LIMIT) begin
      return -KNOT_LIMIT;
    end
    if (longint'(word) > KNOT_LIMIT - 1) begin
      return KNOT_LIMIT - 1;
    end
    return longint'(word);
  endfunction

  // round(v / 2^shift) with halves rounded up
  function automatic longint round_up(longint value, int shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int clamp(longint value, int low, int high);
    if (value < longint'(low)) begin
      return low;
    end
    if (value > longint'(high)) begin
      return high;
    end
    return int'(value);
  endfunction

  // ==========================================================================
  // One frame of one eye
  // ==========================================================================
  class mesh_frame;
    int    width;
    int    height;
    int    out_width;
    int    out_height;
    bit    mesh_en;
    int    knots;
    int    knot_rows;
    int    word_x     [];
    int    word_y     [];

    bit    lit        [];
    int    y_lo       [];
    int    y_hi       [];
    bit    flag       [];
    bit    pace       [];
    int    flags;
    int    paces;
    string name;

    function new(int frame_width, int frame_height, int grid_width, int grid_height, bit enable);
      width      = frame_width;
      height     = frame_height;
      out_width  = enable ? grid_width : frame_width;
      out_height = enable ? grid_height : frame_height;
      mesh_en    = enable;
      knots      = out_width / CELL + 1;
      knot_rows  = (out_height + CELL - 1) / CELL + 1;
      word_x     = new[knots * knot_rows];
      word_y     = new[knots * knot_rows];
      foreach (word_x[k]) begin
        word_x[k] = (k % knots) * CELL * 256;
        word_y[k] = (k / knots) * CELL * 256;
      end
    endfunction

    function void set_knot(int i, int j, int x, int y);
      word_x[j*knots+i] = x;
      word_y[j*knots+i] = y;
    endfunction

    function int items_per_row();
      return 1 + out_width / CELL;
    endfunction

    // Knot in 1/256 px after saturation, identity with the mesh off
    function longint knot(int i, int j, bit axis);
      if (!mesh_en) begin
        int grid;
        grid = axis ? j : i;
        return longint'(grid) * longint'(CELL * 256);
      end
      return saturate(axis ? word_y[j*knots+i] : word_x[j*knots+i]);
    endfunction

    // Knot column value P_i of an output row, 13 fraction bits
    function longint column(int i, int row, bit axis);
      int     j;
      int     fy;
      longint top;
      j   = row / CELL;
      fy  = row % CELL;
      top = knot(i, j, axis);
      return CELL * top + fy * (knot(i, j + 1, axis) - top);
    endfunction

    // Ranges, mesh flags and pace events of every row
    function void prepare();
      longint lead;
      longint value;
      bit     have_lead;
      int     released;
      lit       = new[out_height];
      y_lo      = new[out_height];
      y_hi      = new[out_height];
      flag      = new[out_height];
      pace      = new[out_height];
      flags     = 0;
      paces     = 0;
      released  = 0;
      have_lead = 1'b0;
      lead      = 0;
      for (int row = 0; row < out_height; row++) begin
        longint lo;
        longint hi;
        for (int i = 0; i < knots; i++) begin
          longint y;
          y = round_up(column(i, row, 1'b1), 13);
          if (i == 0 || y < lo) begin
            lo = y;
          end
          if (i == 0 || y > hi) begin
            hi = y;
          end
        end
        lit[row]  = hi >= 0 && lo < longint'(height);
        y_lo[row] = clamp(lo, 0, height - 1);
        y_hi[row] = clamp(hi, 0, height - 1);
        flag[row] = 1'b0;
        pace[row] = 1'b0;
        if (lit[row]) begin
          flag[row] = (y_hi[row] - y_lo[row] >= RING_ROWS) || (y_lo[row] < released);
          if (y_lo[row] > released) begin
            released = y_lo[row];
          end
          value = longint'(y_lo[row]) * width - longint'(row) * out_width;
          pace[row] = have_lead && value < lead - longint'(pace_slack()) * width;
          if (!have_lead || value > lead) begin
            lead = value;
          end
          have_lead = 1'b1;
        end
        flags += int'(flag[row]);
        paces += int'(pace[row]);
      end
    endfunction

    // Item of an output row: index 0 is the header, index c + 1 the seed of cell c
    function mitem_t item(int row, int index);
      mitem_t result;
      result = '0;
      if (index == 0) begin
        result.head       = 1'b1;
        result.range.lit  = lit[row];
        result.range.y_lo = Y_BITS'(y_lo[row]);
        result.range.y_hi = Y_BITS'(y_hi[row]);
      end else begin
        longint x0;
        longint y0;
        x0             = column(index - 1, row, 1'b0);
        y0             = column(index - 1, row, 1'b1);
        result.seed.x  = MPOS_BITS'(CELL * x0);
        result.seed.y  = MPOS_BITS'(CELL * y0);
        result.seed.dx = MPOS_BITS'(column(index, row, 1'b0) - x0);
        result.seed.dy = MPOS_BITS'(column(index, row, 1'b1) - y0);
      end
      return result;
    endfunction

    // Beat of a knot row as the read engine delivers it, filler past the last knot
    function logic [AXI_DATA_BITS-1:0] beat(int j, int b, logic [AXI_DATA_BITS-1:0] filler);
      logic [AXI_DATA_BITS-1:0] data;
      data = filler;
      for (int k = 0; k < 4; k++) begin
        int i;
        i = 4 * b + k;
        if (i < knots) begin
          data[64*k+:32]    = word_x[j*knots+i];
          data[64*k+32+:32] = word_y[j*knots+i];
        end
      end
      return data;
    endfunction

    function int beats_per_row();
      return (knots + 3) / 4;
    endfunction

  endclass

endpackage
