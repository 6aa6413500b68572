// =============================================================================
// tb_pkg.sv : test-case records and lane commands
// =============================================================================

package tb_pkg;

  // ---------------------------------------------------------------------------
  // Lane commands
  // ---------------------------------------------------------------------------
  localparam int CMD_IDLE  = 0;
  localparam int CMD_RUN   = 1;
  localparam int CMD_PROBE = 2;
  localparam int CMD_SAME  = 3;

  // ---------------------------------------------------------------------------
  // Case file records
  // ---------------------------------------------------------------------------
  typedef struct {
    byte         kind;
    int          user;
    int          last;
    int          trig;
    logic [47:0] data;
    int          count;
    string       label;
    int          line;
  } stim_cmd_t;

  typedef struct {
    byte         kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0]  strb;
    int          err;
    int          count;
    string       label;
    int          line;
  } apb_cmd_t;

  typedef struct {
    int          seq;
    int          range;
    int          hit;
    logic [15:0] level;
    logic [15:0] threshold;
    int          depth;
    int          first;
    int          last;
    int          line;
  } dec_rec_t;

  typedef struct {
    bit          summary;
    int          seq;
    int          range;
    int          mode;
    int          depth;
    logic [15:0] level;
    logic [15:0] threshold;
    int          trig;
    logic [15:0] azim;
    int          map;
    logic [15:0] flags;
    int          dets;
    int          cells;
    bit          absent;
    int          line;
  } rpt_rec_t;

  // group fields of the clutter map tap
  typedef struct {
    int          seq;
    int          len;
    int          m;
    logic [15:0] azim;
    int          short_flag;
    int          lost;
    int          line;
  } tap_grp_t;

  // surviving summary whose OVERFLOW is checked once its merged sweeps pass
  typedef struct {
    int          line;
    int          seq;
    logic [15:0] seen_flags;
    int          first;
    int          last;
  } merge_chk_t;

  // ---------------------------------------------------------------------------
  // Same-cycle tests
  // ---------------------------------------------------------------------------
  typedef struct {
    int           seq;
    int           len;
    int           n;
    int           g;
    logic [127:0] hits;
    logic [15:0]  flags;
    logic [63:0]  time_of;
    logic [15:0]  azim;
  } same_sweep_t;

  typedef struct {
    bit          summary;
    int          seq;
    int          range;
    int          depth;
    logic [15:0] flags;
    int          dets;
    int          cells;
    logic [63:0] time_of;
    logic [15:0] azim;
  } same_rec_t;

endpackage
