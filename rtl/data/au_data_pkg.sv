// Data array internal types

package au_data_pkg;

  import au_pkg::*;

  localparam int unsigned WordIndexWidth = $clog2(WordsPerLine);
  localparam int unsigned CheckBits = au_secded_pkg::au_secded_check_width(WordBits);
  localparam int unsigned CodeWordBits = WordBits + CheckBits;
  localparam int unsigned RowBits = WordsPerLine * CodeWordBits;

  typedef logic [WordsPerLine-1:0] word_mask_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [CheckBits-1:0] check_t;
  typedef logic [RowBits-1:0] row_data_t;

  // Accesses a bank performs
  typedef enum logic [1:0] {
    BankRead   = 2'd0,
    BankWrite  = 2'd1,
    BankVictim = 2'd2
  } bank_kind_e;

  // Bank queue entry
  typedef struct packed {
    bank_kind_e kind;
    logic       scrub;
    logic       error;
    line_addr_t addr;
    way_t       way;
    port_id_t   port;
    slot_t      slot;
    evict_id_t  evict;
    line_mask_t mask;
    line_data_t data;
  } bank_op_t;

  // Access waiting for its RAM data
  typedef struct packed {
    bank_kind_e  kind;
    logic        merge;
    logic        snoop;
    tracker_id_t tracker;
    logic        scrub;
    logic        error;
    line_addr_t  addr;
    way_t        way;
    port_id_t    port;
    slot_t       slot;
    evict_id_t   evict;
  } bank_access_t;

  // Corrected line leaving a bank
  typedef struct packed {
    logic       victim;
    logic       error;
    port_id_t   port;
    slot_t      slot;
    evict_id_t  evict;
    line_data_t data;
  } bank_result_t;

  // Info field of a data error event
  typedef struct packed {
    way_t        way;
    logic        multiple;
    word_index_t word;
    check_t      syndrome;
  } data_err_info_t;

  // Error event with its scrub request
  typedef struct packed {
    err_event_t err;
    logic       scrub;
    way_t       way;
  } bank_event_t;

endpackage
