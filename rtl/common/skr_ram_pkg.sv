// Shapes of the ASAP7 RAM macros and the tiling chosen for an array.
package skr_ram_pkg;

  localparam int unsigned FLOP_BITS = 4096;  // arrays up to this size are flops

  // SHAPES
  typedef enum int unsigned {
    FAKERAM7_2048X39,
    FAKERAM7_256X256,
    FAKERAM7_64X256,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM7_256X34,
    FAKERAM7_256X32,
    FAKERAM7_128X64,
    FAKERAM_512X8,
    FAKERAM7_64X28,
    FAKERAM7_64X25,
    FAKERAM_32X46,
    FAKERAM_64X22,
    FAKERAM7_64X21,
    FAKERAM_64X20,
    FAKEREGFILE_32X46
  } shape_e;

  localparam int unsigned NUM_SHAPES = 16;

  // Footprints count the LEF outline and the placement halo on each side, so a
  // tiling of many small macros pays for the space around each one.
  localparam longint unsigned HALO_NM = 2000;
  localparam longint unsigned AREA_MARGIN_PCT = 30;  // footprint allowed above the smallest, to save macros

  // Two-port arrays use fakeregfile_32x46 alone. The router could not reach the
  // pins of fakeregfile_128x64 and fakeregfile_64x64, whatever their halo.
  function automatic bit shape_is_1r1w(shape_e shape);
    return shape == FAKEREGFILE_32X46;
  endfunction

  function automatic int unsigned shape_depth(shape_e shape);
    case (shape)
      FAKERAM7_2048X39:   return 2048;
      FAKERAM7_256X256:   return 256;
      FAKERAM7_64X256:    return 64;
      FAKERAM_256X128:    return 256;
      FAKERAM_256X64:     return 256;
      FAKERAM7_256X34:    return 256;
      FAKERAM7_256X32:    return 256;
      FAKERAM7_128X64:    return 128;
      FAKERAM_512X8:      return 512;
      FAKERAM7_64X28:     return 64;
      FAKERAM7_64X25:     return 64;
      FAKERAM_32X46:      return 32;
      FAKERAM_64X22:      return 64;
      FAKERAM7_64X21:     return 64;
      FAKERAM_64X20:      return 64;
      default:            return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(shape_e shape);
    case (shape)
      FAKERAM7_2048X39:   return 39;
      FAKERAM7_256X256:   return 256;
      FAKERAM7_64X256:    return 256;
      FAKERAM_256X128:    return 128;
      FAKERAM_256X64:     return 64;
      FAKERAM7_256X34:    return 34;
      FAKERAM7_256X32:    return 32;
      FAKERAM7_128X64:    return 64;
      FAKERAM_512X8:      return 8;
      FAKERAM7_64X28:     return 28;
      FAKERAM7_64X25:     return 25;
      FAKERAM_32X46:      return 46;
      FAKERAM_64X22:      return 22;
      FAKERAM7_64X21:     return 21;
      FAKERAM_64X20:      return 20;
      default:            return 46;
    endcase
  endfunction

  // LEF outlines in nm, x then y
  function automatic longint unsigned shape_size_x(shape_e shape);
    case (shape)
      FAKERAM7_2048X39:   return 20330;
      FAKERAM7_256X256:   return 33250;
      FAKERAM7_64X256:    return 33250;
      FAKERAM_256X128:    return 16720;
      FAKERAM_256X64:     return 16720;
      FAKERAM7_256X34:    return 8930;
      FAKERAM7_256X32:    return 8360;
      FAKERAM7_128X64:    return 16720;
      FAKERAM_512X8:      return 4180;
      FAKERAM7_64X28:     return 14630;
      FAKERAM7_64X25:     return 13110;
      FAKERAM_32X46:      return 6080;
      FAKERAM_64X22:      return 5890;
      FAKERAM7_64X21:     return 5510;
      FAKERAM_64X20:      return 5320;
      default:            return 6080;
    endcase
  endfunction

  function automatic longint unsigned shape_size_y(shape_e shape);
    case (shape)
      FAKERAM7_2048X39:   return 166600;
      FAKERAM7_256X256:   return 84000;
      FAKERAM7_64X256:    return 46800;
      FAKERAM_256X128:    return 84000;
      FAKERAM_256X64:     return 42000;
      FAKERAM7_256X34:    return 42000;
      FAKERAM7_256X32:    return 42000;
      FAKERAM7_128X64:    return 21600;
      FAKERAM_512X8:      return 42000;
      FAKERAM7_64X28:     return 6000;
      FAKERAM7_64X25:     return 6000;
      FAKERAM_32X46:      return 11200;
      FAKERAM_64X22:      return 11200;
      FAKERAM7_64X21:     return 11200;
      FAKERAM_64X20:      return 11200;
      default:            return 16800;
    endcase
  endfunction

  // TILING
  function automatic int unsigned tile_rows(shape_e shape, int unsigned depth);
    return (depth + shape_depth(shape) - 1) / shape_depth(shape);
  endfunction

  function automatic int unsigned tile_cols(shape_e shape, int unsigned width);
    return (width + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  function automatic int unsigned tile_count(shape_e shape, int unsigned depth, int unsigned width);
    return tile_rows(shape, depth) * tile_cols(shape, width);
  endfunction

  // Footprint in square nm
  function automatic longint unsigned tile_footprint(shape_e shape, int unsigned depth,
                                                     int unsigned width);
    longint unsigned size_x;
    longint unsigned size_y;
    size_x = shape_size_x(shape) + 2 * HALO_NM;
    size_y = shape_size_y(shape) + 2 * HALO_NM;
    return 64'(tile_count(shape, depth, width)) * size_x * size_y;
  endfunction

  // The fewest macros among the tilings whose footprint is within the margin of
  // the smallest one, the smaller footprint on a tie.
  function automatic shape_e choose_shape(int unsigned depth, int unsigned width, bit is_1r1w);
    longint unsigned least;
    longint unsigned footprint;
    shape_e best;
    bit found;

    least = '1;
    for (int index = 0; index < NUM_SHAPES; index++) begin
      if (shape_is_1r1w(shape_e'(index)) == is_1r1w) begin
        footprint = tile_footprint(shape_e'(index), depth, width);
        if (footprint < least) least = footprint;
      end
    end

    best  = FAKEREGFILE_32X46;
    found = 1'b0;
    for (int index = 0; index < NUM_SHAPES; index++) begin
      if (shape_is_1r1w(shape_e'(index)) == is_1r1w) begin
        footprint = tile_footprint(shape_e'(index), depth, width);
        if (footprint * 100 <= least * (100 + AREA_MARGIN_PCT)) begin
          if (!found || tile_count(
                  shape_e'(index), depth, width
              ) < tile_count(
                  best, depth, width
              ) || (tile_count(
                  shape_e'(index), depth, width
              ) == tile_count(
                  best, depth, width
              ) && footprint < tile_footprint(
                  best, depth, width
              ))) begin
            best  = shape_e'(index);
            found = 1'b1;
          end
        end
      end
    end
    return best;
  endfunction

endpackage
