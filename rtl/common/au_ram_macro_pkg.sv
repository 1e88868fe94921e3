// RAM macro tables

package au_ram_macro_pkg;

  // Arrays up to this size stay in flops. The layout build lowers the limit,
  // because its few slots bring the line-wide arrays of the reorder buffer,
  // write buffer, eviction buffer and home tracker under 4,096 bits, where
  // the shipped builds hold them in macros. At 1,024 bits the snoop buffer
  // and the write mask stay in flops, as in the shipped builds.
`ifdef AU_BUILD_PNR
  localparam int unsigned FlopMaxBits = 1024;
`else
  localparam int unsigned FlopMaxBits = 4096;
`endif

  // Placement halo around every macro, in nanometres
  localparam longint unsigned HaloNm = 2000;

  typedef enum logic [3:0] {
    Fakeram7_128x64,
    Fakeram7_2048x39,
    Fakeram7_256x256,
    Fakeram7_256x32,
    Fakeram7_256x34,
    Fakeram7_64x21,
    Fakeram7_64x25,
    Fakeram7_64x256,
    Fakeram7_64x28,
    Fakeram_256x128,
    Fakeram_256x64,
    Fakeram_32x46,
    Fakeram_512x8,
    Fakeram_64x20,
    Fakeram_64x22
  } single_port_e;

  localparam int unsigned SinglePortKinds = 15;

  typedef enum logic [1:0] {
    Fakeregfile_128x64,
    Fakeregfile_32x46,
    Fakeregfile_64x64
  } register_file_e;

  localparam int unsigned RegisterFileKinds = 3;

  typedef struct packed {
    int unsigned    depth;
    int unsigned    width;
    longint unsigned x_nm;
    longint unsigned y_nm;
  } shape_t;

  // Macro sizes from the platform's LEF files
  function automatic shape_t single_port_shape(single_port_e kind);
    case (kind)
      Fakeram7_128x64:  return '{128, 64, 16720, 21600};
      Fakeram7_2048x39: return '{2048, 39, 20330, 166600};
      Fakeram7_256x256: return '{256, 256, 33250, 84000};
      Fakeram7_256x32:  return '{256, 32, 8360, 42000};
      Fakeram7_256x34:  return '{256, 34, 8930, 42000};
      Fakeram7_64x21:   return '{64, 21, 5510, 11200};
      Fakeram7_64x25:   return '{64, 25, 13110, 6000};
      Fakeram7_64x256:  return '{64, 256, 33250, 46800};
      Fakeram7_64x28:   return '{64, 28, 14630, 6000};
      Fakeram_256x128:  return '{256, 128, 16720, 84000};
      Fakeram_256x64:   return '{256, 64, 16720, 42000};
      Fakeram_32x46:    return '{32, 46, 6080, 11200};
      Fakeram_512x8:    return '{512, 8, 4180, 42000};
      Fakeram_64x20:    return '{64, 20, 5320, 11200};
      default:          return '{64, 22, 5890, 11200};
    endcase
  endfunction

  function automatic shape_t register_file_shape(register_file_e kind);
    case (kind)
      Fakeregfile_128x64: return '{128, 64, 8360, 33600};
      Fakeregfile_32x46:  return '{32, 46, 6080, 16800};
      default:            return '{64, 64, 8360, 28000};
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Macros across one mask group, and across the word
  function automatic int unsigned group_columns(int unsigned group_width, shape_t shape);
    return ceil_div(group_width, shape.width);
  endfunction

  function automatic int unsigned word_columns(int unsigned width, int unsigned group_width,
                                               shape_t shape);
    return (width / group_width) * group_columns(group_width, shape);
  endfunction

  function automatic longint unsigned tiling_cost(int unsigned depth, int unsigned width,
                                                  int unsigned group_width, shape_t shape);
    longint unsigned macros;
    macros = longint'(ceil_div(depth, shape.depth)) *
        longint'(word_columns(width, group_width, shape));
    return macros * (shape.x_nm + 2 * HaloNm) * (shape.y_nm + 2 * HaloNm);
  endfunction

  // Pick the one-port macro that tiles the array in the least area. Every
  // mask group gets macros of its own, because these macros have no write
  // mask.
  function automatic single_port_e pick_single_port(int unsigned depth, int unsigned width,
                                                    int unsigned group_width);
    single_port_e best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = Fakeram7_2048x39;
    best_cost = tiling_cost(depth, width, group_width, single_port_shape(best));
    for (int kind = 0; kind < SinglePortKinds; kind++) begin
      cost = tiling_cost(depth, width, group_width, single_port_shape(single_port_e'(kind)));
      if (cost < best_cost) begin
        best = single_port_e'(kind);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Pick the register file that tiles the array in the least area. These
  // have a bit write mask, so the word is cut only by width.
  function automatic register_file_e pick_register_file(int unsigned depth, int unsigned width);
    register_file_e  best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = Fakeregfile_128x64;
    best_cost = tiling_cost(depth, width, width, register_file_shape(best));
    for (int kind = 0; kind < RegisterFileKinds; kind++) begin
      cost = tiling_cost(depth, width, width, register_file_shape(register_file_e'(kind)));
      if (cost < best_cost) begin
        best = register_file_e'(kind);
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
