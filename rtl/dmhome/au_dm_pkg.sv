// Device-memory home definitions

package au_dm_pkg;

  import au_pkg::*;

  // Tracker states
  typedef enum logic [3:0] {
    TrackFree = 4'd0,
    TrackLookup = 4'd1,
    TrackLookupWait = 4'd2,
    TrackFlip = 4'd3,
    TrackFlipSent = 4'd4,
    TrackFlipWait = 4'd5,
    TrackPipe = 4'd6,
    TrackPipeWait = 4'd7,
    TrackLineWait = 4'd8,
    TrackIssue = 4'd9,
    TrackIssued = 4'd10,
    TrackMemWait = 4'd11,
    TrackRelease = 4'd12,
    TrackLineBusy = 4'd13
  } track_state_e;

  // Tracker free events per cycle
  localparam int unsigned RetireSources = 4;

  // M2S request class
  typedef enum logic [1:0] {
    TrackRead  = 2'd0,
    TrackWrite = 2'd1,
    TrackInv   = 2'd2
  } track_kind_e;

  // What the issue stage does for a tracker
  typedef enum logic [2:0] {
    ActionMemRead = 3'd0,
    ActionMemWrite = 3'd1,
    ActionDrsLine = 3'd2,
    ActionDrsPoison = 3'd3,
    ActionNdr = 3'd4
  } track_action_e;

  // Flip state reported by the bias lookup
  typedef enum logic [1:0] {
    FlipNone = 2'd0,
    FlipToHost = 2'd1,
    FlipToDevice = 2'd2
  } flip_state_e;

  // Line of a host access after its S3 decision: the cached copy when it was
  // dirty, so the home can send it or merge the host's bytes over it
  typedef struct packed {
    tracker_id_t tracker;
    logic        dirty;
    logic        poison;
    line_data_t  data;
  } host_line_t;

endpackage
