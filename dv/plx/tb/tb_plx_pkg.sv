// =============================================================================
// tb_plx_pkg.sv : plot extractor case records and field decoding
// =============================================================================

package tb_plx_pkg;

  // The include sizes its queues from PLOT_MAX. Only the field positions and
  // register addresses are used here, and they do not depend on it.
  localparam int PLOT_MAX = 256;
  `include "pk_plx_defs.vh"

  localparam int REC_BEATS = PLX_OUT_BEATS;

  // ---------------------------------------------------------------------------
  // Case file records
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [63:0] data;
    bit          last;
    int          hold;
    int          line;
  } in_beat_t;

  typedef enum int {
    ANCHOR_RECORDS,
    ANCHOR_CYCLE,
    ANCHOR_END
  } anchor_e;

  typedef struct {
    bit          write;
    bit          pin;
    anchor_e     anchor;
    int          at;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    bit          err;
    int          line;
  } apb_cmd_t;

  typedef logic [63:0] plot_rec_t[REC_BEATS];

  // ---------------------------------------------------------------------------
  // Plot record fields
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;
    int    beat;
    int    lsb;
    int    width;
  } field_t;

  localparam int FIELD_COUNT = 17;

  function automatic field_t plot_field(input int index);
    case (index)
      0:       return '{"type", 0, PLX_P0_TYPE_LSB, PLX_TYPE_W};
      1:       return '{"flags", 0, PLX_P0_FLAGS_LSB, PLX_PFLAGS_W};
      2:       return '{"pseq", 0, PLX_P0_PSEQ_LSB, PLX_PSEQ_W};
      3:       return '{"lost", 0, PLX_P0_LOST_LSB, PLX_LOST_W};
      4:       return '{"cells", 0, PLX_P0_CELLS_LSB, PLX_CNT_W};
      5:       return '{"range_centroid", 1, PLX_P1_RC_LSB, PLX_RC_W};
      6:       return '{"azimuth_centroid", 1, PLX_P1_AC_LSB, PLX_AC_W};
      7:       return '{"range_min", 1, PLX_P1_RMIN_LSB, PLX_RNG_W};
      8:       return '{"range_max", 1, PLX_P1_RMAX_LSB, PLX_RNG_W};
      9:       return '{"azimuth_first", 2, PLX_P2_AZ_FIRST_LSB, PLX_AZ_W};
      10:      return '{"azimuth_last", 2, PLX_P2_AZ_LAST_LSB, PLX_AZ_W};
      11:      return '{"peak", 2, PLX_P2_PEAK_LSB, PLX_LVL_W};
      12:      return '{"peak_range", 2, PLX_P2_PEAK_R_LSB, PLX_RNG_W};
      13:      return '{"peak_azimuth", 3, PLX_P3_PEAK_AZ_LSB, PLX_AZ_W};
      14:      return '{"sweeps", 3, PLX_P3_SWEEPS_LSB, PLX_SWEEPS_W};
      15:      return '{"sum_w", 3, PLX_P3_SW_LSB, PLX_SW_W};
      16:      return '{"peak_time", 4, 0, PLX_TIME_W};
      default: return '{"", 0, 0, 0};
    endcase
  endfunction

  function automatic logic [63:0] field_value(input logic [63:0] beat, input field_t f);
    logic [63:0] mask;
    mask = f.width >= 64 ? '1 : (64'd1 << f.width) - 64'd1;
    return (beat >> f.lsb) & mask;
  endfunction

  // bits of a beat that no field covers, which must read as zero
  function automatic logic [63:0] unlisted_bits(input int beat);
    logic [63:0] used;
    field_t      f;
    used = '0;
    for (int i = 0; i < FIELD_COUNT; i++) begin
      f = plot_field(i);
      if (f.width != 0 && f.beat == beat) begin
        used |= (f.width >= 64 ? '1 : (64'd1 << f.width) - 64'd1) << f.lsb;
      end
    end
    return ~used;
  endfunction

  function automatic string flag_names(input logic [63:0] flags);
    string text;
    text = "";
    if (flags[PLX_PF_MERGED]) text = {text, " MERGED"};
    if (flags[PLX_PF_SPLIT]) text = {text, " SPLIT"};
    if (flags[PLX_PF_TRUNCATED]) text = {text, " TRUNCATED"};
    if (flags[PLX_PF_INCOMPLETE]) text = {text, " INCOMPLETE"};
    if (flags[PLX_PF_FLUSHED]) text = {text, " FLUSHED"};
    if (flags[7:5] != 3'b000) text = {text, $sformatf(" bits %b", flags[7:5])};
    return text == "" ? "none" : text.substr(1, text.len() - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Record text and differences
  // ---------------------------------------------------------------------------
  function automatic string plot_text(input plot_rec_t rec);
    return $sformatf({"pseq %0d flags %s lost %0d cells %0d sweeps %0d r %0d..%0d rc %04h ac %05h ",
                      "az %04h..%04h peak %04h at %0d/%04h sum_w %0d time %016h"},
                     rec[0][PLX_P0_PSEQ_LSB+:PLX_PSEQ_W],
                     flag_names(64'(rec[0][PLX_P0_FLAGS_LSB+:PLX_PFLAGS_W])),
                     rec[0][PLX_P0_LOST_LSB+:PLX_LOST_W], rec[0][PLX_P0_CELLS_LSB+:PLX_CNT_W],
                     rec[3][PLX_P3_SWEEPS_LSB+:PLX_SWEEPS_W], rec[1][PLX_P1_RMIN_LSB+:PLX_RNG_W],
                     rec[1][PLX_P1_RMAX_LSB+:PLX_RNG_W], rec[1][PLX_P1_RC_LSB+:PLX_RC_W],
                     rec[1][PLX_P1_AC_LSB+:PLX_AC_W], rec[2][PLX_P2_AZ_FIRST_LSB+:PLX_AZ_W],
                     rec[2][PLX_P2_AZ_LAST_LSB+:PLX_AZ_W], rec[2][PLX_P2_PEAK_LSB+:PLX_LVL_W],
                     rec[2][PLX_P2_PEAK_R_LSB+:PLX_RNG_W], rec[3][PLX_P3_PEAK_AZ_LSB+:PLX_AZ_W],
                     rec[3][PLX_P3_SW_LSB+:PLX_SW_W], rec[4]);
  endfunction

  // Field-level differences, empty when the records agree.
  function automatic string plot_diff(input plot_rec_t expected, input plot_rec_t seen);
    string       text;
    field_t      f;
    logic [63:0] want;
    logic [63:0] got;
    text = "";
    for (int i = 0; i < FIELD_COUNT; i++) begin
      f = plot_field(i);
      if (f.width == 0) continue;
      want = field_value(expected[f.beat], f);
      got  = field_value(seen[f.beat], f);
      if (got !== want) begin
        if (f.name == "flags")
          text = {text, $sformatf(" flags expected %s seen %s", flag_names(want), flag_names(got))};
        else text = {text, $sformatf(" %s expected 0x%0h seen 0x%0h", f.name, want, got)};
      end
    end
    for (int beat = 0; beat < REC_BEATS; beat++) begin
      if (((seen[beat] ^ expected[beat]) & unlisted_bits(beat)) !== '0)
        text = {text, $sformatf(" beat %0d unlisted bits expected %016h seen %016h", beat,
                                expected[beat] & unlisted_bits(beat), seen[beat] & unlisted_bits(beat))};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Seeded randomness for the sink
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] next_random(input logic [63:0] state);
    logic [63:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  function automatic string base_name(input string path);
    int start;
    start = 0;
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == "/" && i + 1 < path.len()) start = i + 1;
    return path.substr(start, path.len() - 1);
  endfunction

endpackage
