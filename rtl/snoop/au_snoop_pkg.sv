// Snoop engine definitions

package au_snoop_pkg;

  import au_pkg::*;
  import au_cxl_pkg::*;

  // Longest time one pass of a snoop that meets no MSHR or eviction entry may
  // spend between its tracker and the S3 decision
  localparam int unsigned AgeBound = 64;
  localparam int unsigned AgeWidth = $clog2(AgeBound + 1);

  // Cycles a ready snoop that has met a conflict gives way to snoops without one
  localparam int unsigned YieldBound = 16;

  // Where a tracker is in its snoop's life
  typedef enum logic [3:0] {
    TrackFree   = 4'd0,
    TrackReady  = 4'd1,
    TrackIssued = 4'd2,
    TrackWait   = 4'd3,
    TrackEvict  = 4'd4,
    TrackReply  = 4'd5,
    TrackStage  = 4'd6,
    TrackData   = 4'd7,
    TrackSlot   = 4'd8
  } track_phase_e;

  typedef struct packed {
    track_phase_e        phase;
    h2d_req_opcode_e     opcode;
    uqid_t               uqid;
    line_addr_t          addr;
    d2h_rsp_opcode_e     rsp;
    logic                rsp_pending;
    logic                data_wait;
    logic                data_pending;
    logic                poison;
    logic                woken;
    logic                conflict;
    logic [AgeWidth-1:0] age;
    evict_id_t           evict_id;
  } tracker_t;

  function automatic op_kind_e snoop_kind(h2d_req_opcode_e opcode);
    case (opcode)
      SnpInv:  return OpSnpInv;
      SnpCur:  return OpSnpCur;
      default: return OpSnpData;
    endcase
  endfunction

  // Response from the state the snoop found in the array
  function automatic d2h_rsp_opcode_e array_response(h2d_req_opcode_e opcode, mesi_e state);
    if (state == StateI) begin
      return RspIHitI;
    end
    case (opcode)
      SnpInv:  return (state == StateM) ? RspIFwdM : RspIHitSE;
      SnpCur:  return (state == StateM) ? RspVFwdV : RspVHitV;
      default: return (state == StateM) ? RspSFwdM : RspSHitSE;
    endcase
  endfunction

  // Response from an eviction entry, which gives the line up unless SnpCur
  function automatic d2h_rsp_opcode_e evict_response(h2d_req_opcode_e opcode,
                                                     evict_snoop_outcome_e outcome);
    case (outcome)
      EvictSnoopClean: return (opcode == SnpCur) ? RspVHitV : RspIHitSE;
      EvictSnoopDirty: return (opcode == SnpCur) ? RspVFwdV : RspIFwdM;
      default: return RspIHitI;
    endcase
  endfunction

  function automatic logic forwards(d2h_rsp_opcode_e rsp);
    return (rsp == RspSFwdM) || (rsp == RspIFwdM) || (rsp == RspVFwdV);
  endfunction

endpackage
