package hk_ram_macro_pkg;

  localparam longint FLOP_MAX_BITS = 4096;

  // placement halo on every side, in units of 10 nm
  localparam int MACRO_HALO = 200;

  // single port macros of the platform, no write mask
  typedef enum int {
    FAKERAM7_128X64,
    FAKERAM7_2048X39,
    FAKERAM7_256X256,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X256,
    FAKERAM7_64X28,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_32X46,
    FAKERAM_512X8,
    FAKERAM_64X20,
    FAKERAM_64X22,
    SP_MACRO_COUNT
  } sp_macro_e;

  // one read and one write port
  typedef enum int {
    FAKEREGFILE_128X64,
    FAKEREGFILE_64X64,
    FAKEREGFILE_32X46,
    RF_MACRO_COUNT
  } rf_macro_e;

  // words, bits, and the LEF footprint in units of 10 nm
  typedef struct packed {
    int depth;
    int width;
    int size_x;
    int size_y;
  } macro_shape_t;

  function automatic macro_shape_t sp_shape(sp_macro_e macro);
    case (macro)
      FAKERAM7_128X64:  return '{128, 64, 1672, 2160};
      FAKERAM7_2048X39: return '{2048, 39, 2033, 16660};
      FAKERAM7_256X256: return '{256, 256, 3325, 8400};
      FAKERAM7_256X32:  return '{256, 32, 836, 4200};
      FAKERAM7_256X34:  return '{256, 34, 893, 4200};
      FAKERAM7_64X21:   return '{64, 21, 551, 1120};
      FAKERAM7_64X25:   return '{64, 25, 1311, 600};
      FAKERAM7_64X256:  return '{64, 256, 3325, 4680};
      FAKERAM7_64X28:   return '{64, 28, 1463, 600};
      FAKERAM_256X128:  return '{256, 128, 1672, 8400};
      FAKERAM_256X64:   return '{256, 64, 1672, 4200};
      FAKERAM_32X46:    return '{32, 46, 608, 1120};
      FAKERAM_512X8:    return '{512, 8, 418, 4200};
      FAKERAM_64X20:    return '{64, 20, 532, 1120};
      FAKERAM_64X22:    return '{64, 22, 589, 1120};
      default:          return '{0, 0, 0, 0};
    endcase
  endfunction

  function automatic macro_shape_t rf_shape(rf_macro_e macro);
    case (macro)
      FAKEREGFILE_128X64: return '{128, 64, 836, 3360};
      FAKEREGFILE_64X64:  return '{64, 64, 836, 2800};
      FAKEREGFILE_32X46:  return '{32, 46, 608, 1680};
      default:            return '{0, 0, 0, 0};
    endcase
  endfunction

  function automatic bit use_flops(int depth, int width);
    return longint'(depth) * longint'(width) <= FLOP_MAX_BITS;
  endfunction

  function automatic longint ceil_div(longint value, longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic longint tiling_cost(int depth, int width, macro_shape_t shape);
    longint rows = ceil_div(longint'(depth), longint'(shape.depth));
    longint columns = ceil_div(longint'(width), longint'(shape.width));
    int footprint_x = shape.size_x + 2 * MACRO_HALO;
    int footprint_y = shape.size_y + 2 * MACRO_HALO;
    return rows * columns * longint'(footprint_x) * longint'(footprint_y);
  endfunction

  function automatic sp_macro_e sp_macro_pick(int depth, int width);
    sp_macro_e best = FAKERAM7_128X64;
    longint best_cost = -1;
    for (int index = 0; index < SP_MACRO_COUNT; index++) begin
      longint cost = tiling_cost(depth, width, sp_shape(sp_macro_e'(index)));
      if (best_cost < 0 || cost < best_cost) begin
        best = sp_macro_e'(index);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic rf_macro_e rf_macro_pick(int depth, int width);
    rf_macro_e best = FAKEREGFILE_128X64;
    longint best_cost = -1;
    for (int index = 0; index < RF_MACRO_COUNT; index++) begin
      longint cost = tiling_cost(depth, width, rf_shape(rf_macro_e'(index)));
      if (best_cost < 0 || cost < best_cost) begin
        best = rf_macro_e'(index);
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
