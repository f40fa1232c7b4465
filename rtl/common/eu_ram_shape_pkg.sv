// Macro shapes of the RAM wrappers and the choice of tiling, evaluated while elaborating.
package eu_ram_shape_pkg;

  typedef enum bit {
    ShapeSram,    // one-port SRAM macros behind eu_ram_sp
    ShapeRegfile  // register files with a read and a write port behind eu_ram_1r1w
  } shape_kind_e;

  localparam int unsigned NumSramShapes = 15;
  localparam int unsigned NumRegfileShapes = 3;
  localparam int unsigned MinMacroBits = 4096;  // smallest macro the floorplan takes

  // SHAPE TABLES
  function automatic int unsigned num_shapes(shape_kind_e kind);
    return (kind == ShapeSram) ? NumSramShapes : NumRegfileShapes;
  endfunction

  function automatic int unsigned shape_depth(shape_kind_e kind, int unsigned shape);
    if (kind == ShapeRegfile) begin
      case (shape)
        0: return 128;
        1: return 64;
        2: return 32;
        default: return 0;
      endcase
    end
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 64;
      13: return 64;
      14: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned shape_width(shape_kind_e kind, int unsigned shape);
    if (kind == ShapeRegfile) begin
      case (shape)
        0: return 64;
        1: return 64;
        2: return 46;
        default: return 0;
      endcase
    end
    case (shape)
      0: return 39;
      1: return 256;
      2: return 32;
      3: return 34;
      4: return 64;
      5: return 256;
      6: return 28;
      7: return 25;
      8: return 21;
      9: return 128;
      10: return 64;
      11: return 8;
      12: return 22;
      13: return 20;
      14: return 46;
      default: return 0;
    endcase
  endfunction

  // Footprint with a 2 um halo, in units of (0.01 um)^2
  function automatic longint unsigned shape_area(shape_kind_e kind, int unsigned shape);
    if (kind == ShapeRegfile) begin
      case (shape)
        0: return 4647360;
        1: return 3955200;
        2: return 2096640;
        default: return 0;
      endcase
    end
    case (shape)
      0: return 41506980;
      1: return 32780000;
      2: return 5685600;
      3: return 5947800;
      4: return 5304320;
      5: return 18923000;
      6: return 1863000;
      7: return 1711000;
      8: return 1445520;
      9: return 18233600;
      10: return 9531200;
      11: return 3762800;
      12: return 1503280;
      13: return 1416640;
      14: return 1532160;
      default: return 0;
    endcase
  endfunction

  // TILING
  function automatic int unsigned tiles_of(shape_kind_e kind, int unsigned shape,
                                           int unsigned depth, int unsigned width);
    return ((depth + shape_depth(kind, shape) - 1) / shape_depth(kind, shape)) *
        ((width + shape_width(kind, shape) - 1) / shape_width(kind, shape));
  endfunction

  function automatic longint unsigned footprint(shape_kind_e kind, int unsigned shape,
                                                int unsigned depth, int unsigned width);
    return shape_area(kind, shape) * longint'(tiles_of(kind, shape, depth, width));
  endfunction

  // Shapes under the macro floor are never chosen, so a small array takes part of a larger macro.
  function automatic bit usable(shape_kind_e kind, int unsigned shape);
    return shape_depth(kind, shape) * shape_width(kind, shape) >= MinMacroBits;
  endfunction

  function automatic longint unsigned smallest_footprint(shape_kind_e kind, int unsigned depth,
                                                         int unsigned width);
    longint unsigned smallest;
    smallest = footprint(kind, 0, depth, width);
    for (int unsigned shape = 1; shape < num_shapes(kind); shape++) begin
      if (usable(kind, shape) && footprint(kind, shape, depth, width) < smallest) begin
        smallest = footprint(kind, shape, depth, width);
      end
    end
    return smallest;
  endfunction

  // The fewest tiles within 10% of the smallest footprint win, ties go to the smaller footprint.
  // Footprint alone picks 65 tiles of 64 words for a 4,160-word table, and every tile adds a
  // read mux input and a halo, so a few percent of area is traded for far fewer macros.
  function automatic int unsigned best_shape(shape_kind_e kind, int unsigned depth,
                                             int unsigned width);
    int unsigned best;
    best = num_shapes(kind);
    for (int unsigned shape = 0; shape < num_shapes(kind); shape++) begin
      if (usable(
              kind, shape
          ) && footprint(
              kind, shape, depth, width
          ) * 10 <= smallest_footprint(
              kind, depth, width
          ) * 11) begin
        if (best == num_shapes(
                kind
            ) || tiles_of(
                kind, shape, depth, width
            ) < tiles_of(
                kind, best, depth, width
            )) begin
          best = shape;
        end else if (tiles_of(
                kind, shape, depth, width
            ) == tiles_of(
                kind, best, depth, width
            ) && footprint(
                kind, shape, depth, width
            ) < footprint(
                kind, best, depth, width
            )) begin
          best = shape;
        end
      end
    end
    return best;
  endfunction

endpackage
