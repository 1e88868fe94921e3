// MSHR file definitions

package au_mshr_pkg;

  import au_pkg::*;

  // Operation index within one entry: 0 is the primary, 1 and up the merges
  localparam int unsigned OpIndexWidth = 4;
  localparam int unsigned MaxMerges = 2 ** OpIndexWidth - 2;

  typedef logic [OpIndexWidth-1:0] op_index_t;

  // One MSHR entry, kept in flops
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    miss_kind_e kind;
    logic       has_way;
    way_t       way;
    logic       to_evict;
    op_index_t  merges;
    op_index_t  next;
    logic       sent;
    logic       go;
    mesi_e      state;
    logic       error;
    logic       protocol;
    logic       data;
    logic       filled;
    logic       installed;
    logic       dirty;
    logic       poison;
    logic       closing;
    logic       step;
    logic       step_full;
    logic       snooped;
    logic       device;
    logic       data_owed;
  } entry_t;

  // Entry fields written at allocation and only read by index, as each
  // reader needs them
  typedef struct packed {
    line_addr_t addr;
    evict_id_t  evict;
    mshr_op_t   primary;
  } entry_info_t;

  typedef struct packed {
    line_addr_t addr;
    mshr_op_t   primary;
  } run_info_t;

  typedef struct packed {
    line_addr_t addr;
    evict_id_t  evict;
  } tag_info_t;

  // What the runner did to one entry in this cycle
  typedef struct packed {
    logic      valid;
    mshr_id_t  id;
    logic      answered;
    op_index_t next;
    logic      wrote;
    logic      full;
    logic      requeue;
    logic      finish;
    logic      step;
  } run_event_t;

  // Grants that match each request kind
  function automatic logic grant_matches(miss_kind_e kind, mesi_e state);
    case (kind)
      MissRdShared: return (state == StateS) || (state == StateE);
      MissRdCurr: return state == StateI;
      default: return (state == StateE) || (state == StateM);
    endcase
  endfunction

  function automatic logic expects_data(miss_kind_e kind);
    return kind != MissRdOwnNoData;
  endfunction

endpackage
