// Eviction buffer definitions

package au_evict_pkg;

  import au_pkg::evict_kind_e;
  import au_pkg::port_id_t;
  import au_pkg::slot_t;
  import au_cxl_pkg::uqid_t;

  // Control state of one entry
  typedef struct packed {
    evict_kind_e kind;
    logic        req_wait;
    logic        req_sent;
    logic        data_wait;
    logic        from_victim;
    logic        pulled;
    logic        finished;
    logic        failed;
    logic        poison;
    logic        go;
    logic        snooped;
    logic        memory_due;
    logic        memory_busy;
    uqid_t       uqid;
    port_id_t    port;
    slot_t       slot;
  } evict_entry_t;

endpackage
