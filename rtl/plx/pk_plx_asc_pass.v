// =============================================================================
// pk_plx_asc_pass.v : pass stream, components and accumulators
// =============================================================================

module pk_plx_asc_pass #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    run_valid,
    run_kind,
    run_lo,
    run_hi,
    run_cells,
    run_sw,
    run_swr,
    run_peak,
    run_peak_range,
    run_cut_lo,
    run_cut_hi,
    run_new_cut,
    asc_run_ready,
    idle,
    pass_start,
    pass_end,
    sw_seq,
    sw_az,
    sw_elapsed,
    cfg_gap_r,
    cfg_gap_az,
    cfg_ext_az,
    prev_inc,
    lh_valid,
    lh_entry,
    lh_done,
    lh_pop,
    st_busy,
    st_rd,
    st_rd_id,
    st_rdata,
    bnd_s3,
    bnd_pos_s3,
    bnd_kind_s3,
    end_s3,
    cls_s3,
    cls_id_s3,
    cls_flags_s3,
    free_s3,
    free_id_s3,
    mem_s3,
    mem_first_s3,
    mem_x_s3,
    mem_neg_s3,
    mem_mag_s3,
    mem_swa_s3,
    fin_s3,
    fin_type_s3,
    fin_trunc_s3,
    fin_entry_s3,
    fin_id_s3,
    fin_lo_s3,
    fin_hi_s3,
    fin_age_s3,
    fin_lazy_s3,
    fin_neg_s3,
    fin_mag_s3,
    fin_rn_s3,
    fin_rsw_s3,
    fin_rswr_s3,
    fin_rlo_s3,
    fin_rhi_s3,
    fin_rq_s3,
    fin_rqr_s3,
    fin_rflags_s3
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Item kinds and widths
  // ---------------------------------------------------------------------------
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_RUN = 2'd1;
  localparam [1:0] KIND_END = 2'd2;

  localparam [1:0] ITEM_PLOT = 2'd0;
  localparam [1:0] ITEM_RUN = 2'd1;
  localparam [1:0] ITEM_BND = 2'd2;
  localparam [1:0] ITEM_END = 2'd3;

  localparam [1:0] FIN_AGE = 2'd0;
  localparam [1:0] FIN_NEW = 2'd1;
  localparam [1:0] FIN_EXT = 2'd2;

  localparam KEY_W = PLX_RNG_W + 1;
  localparam GAP_W = PLX_RNG_W + 2;
  localparam RSW_W = PLX_RNG_W + PLX_LVL_W;
  localparam MAG_W = PLX_AZ_W + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire run_valid;
  input wire [1:0] run_kind;
  input wire [PLX_RNG_W-1:0] run_lo;
  input wire [PLX_RNG_W-1:0] run_hi;
  input wire [PLX_RUN_CNT_W-1:0] run_cells;
  input wire [PLX_RUN_SW_W-1:0] run_sw;
  input wire [PLX_RUN_SWR_W-1:0] run_swr;
  input wire [PLX_LVL_W-1:0] run_peak;
  input wire [PLX_RNG_W-1:0] run_peak_range;
  input wire [1:0] run_cut_lo;
  input wire [1:0] run_cut_hi;
  input wire run_new_cut;
  output wire asc_run_ready;
  input wire idle;
  output wire pass_start;
  output wire pass_end;
  input wire [PLX_SEQ_W-1:0] sw_seq;
  input wire [PLX_AZ_W-1:0] sw_az;
  input wire [PLX_SEQ_W-1:0] sw_elapsed;
  input wire [PLX_GAP_R_W-1:0] cfg_gap_r;
  input wire [PLX_GAP_AZ_W-1:0] cfg_gap_az;
  input wire [PLX_EXT_AZ_W-1:0] cfg_ext_az;
  input wire prev_inc;
  input wire lh_valid;
  input wire [PLX_LE_W-1:0] lh_entry;
  input wire lh_done;
  output wire lh_pop;
  input wire st_busy;
  output wire st_rd;
  output wire [PLX_ID_W-1:0] st_rd_id;
  input wire [PLX_ST_W-1:0] st_rdata;
  output reg bnd_s3;
  output reg [PLX_RNG_W-1:0] bnd_pos_s3;
  output reg bnd_kind_s3;
  output reg end_s3;
  output reg cls_s3;
  output reg [PLX_ID_W-1:0] cls_id_s3;
  output reg [PLX_PFLAGS_W-1:0] cls_flags_s3;
  output reg free_s3;
  output wire [PLX_ID_W-1:0] free_id_s3;
  output reg mem_s3;
  output reg mem_first_s3;
  output wire [PLX_SW_W-1:0] mem_x_s3;
  output wire mem_neg_s3;
  output wire [MAG_W-1:0] mem_mag_s3;
  output wire [PLX_SWA_W-1:0] mem_swa_s3;
  output reg fin_s3;
  output reg [1:0] fin_type_s3;
  output reg fin_trunc_s3;
  output wire [PLX_ST_W-1:0] fin_entry_s3;
  output wire [PLX_ID_W-1:0] fin_id_s3;
  output wire [PLX_RNG_W-1:0] fin_lo_s3;
  output wire [PLX_RNG_W-1:0] fin_hi_s3;
  output wire [PLX_AGE_W-1:0] fin_age_s3;
  output wire fin_lazy_s3;
  output wire fin_neg_s3;
  output wire [MAG_W-1:0] fin_mag_s3;
  output wire [PLX_CNT_W-1:0] fin_rn_s3;
  output wire [RSW_W-1:0] fin_rsw_s3;
  output wire [PLX_SWR_W-1:0] fin_rswr_s3;
  output wire [PLX_RNG_W-1:0] fin_rlo_s3;
  output wire [PLX_RNG_W-1:0] fin_rhi_s3;
  output wire [PLX_LVL_W-1:0] fin_rq_s3;
  output wire [PLX_RNG_W-1:0] fin_rqr_s3;
  output wire [PLX_PFLAGS_W-1:0] fin_rflags_s3;

  // ===========================================================================
  // A0: source selection
  // ===========================================================================
  reg asc_active_q;
  reg asc_ptaken_q;
  reg asc_nc_valid_q;
  reg [PLX_RNG_W-1:0] asc_nc_pos_q;
  reg asc_nc_kind_q;
  wire asc_take;
  wire asc_run_det;
  wire asc_run_end;
  wire asc_list_known;
  wire asc_other_avail;
  wire asc_other_nc;
  wire [KEY_W-1:0] asc_key_run;
  wire [KEY_W-1:0] asc_key_lp;
  wire [KEY_W-1:0] asc_key_lb;
  wire [KEY_W-1:0] asc_key_nc;
  wire [KEY_W-1:0] asc_key_list;
  wire [KEY_W-1:0] asc_key_other;
  wire asc_sel_run;
  wire asc_sel_other;
  wire asc_sel_end;
  wire asc_sel_start;
  wire asc_lh_bvalid;
  wire asc_sel_plot;
  wire asc_with_bnd;

  assign asc_lh_bvalid = lh_entry[PLX_LE_BVALID];
  assign asc_run_det = run_valid && (run_kind == KIND_RUN);
  assign asc_run_end = run_valid && (run_kind == KIND_END);
  assign asc_list_known = lh_valid || lh_done;

  assign asc_key_run = {run_lo, 1'b0};
  assign asc_key_lp = {lh_entry[PLX_LE_LO_LSB+:PLX_RNG_W], 1'b0};
  assign asc_key_lb = {lh_entry[PLX_LE_BPOS_LSB+:PLX_RNG_W], 1'b1};
  assign asc_key_nc = {asc_nc_pos_q, 1'b1};
  assign asc_key_list = asc_ptaken_q ? asc_key_lb : asc_key_lp;

  // The pending new cut competes with the list head, then the winner with the run.
  assign asc_other_nc = asc_nc_valid_q && (!lh_valid || (asc_key_nc < asc_key_list));
  assign asc_other_avail = asc_nc_valid_q || lh_valid;
  assign asc_key_other = asc_other_nc ? asc_key_nc : asc_key_list;

  // A list item is taken only once the next run is known, and a run only
  // once the list head is known, so keys leave in ascending order.
  assign asc_sel_run = asc_active_q && asc_take && asc_run_det && asc_list_known &&
                       (!asc_other_avail || (asc_key_run <= asc_key_other));
  assign asc_sel_other = asc_active_q && asc_take && asc_other_avail && asc_list_known &&
                         (asc_run_end || (asc_run_det && (asc_key_other < asc_key_run)));
  assign asc_sel_end = asc_active_q && asc_take && asc_run_end && lh_done && !asc_nc_valid_q;
  assign asc_sel_start = !asc_active_q && idle && run_valid && (run_kind == KIND_START);

  assign asc_run_ready = asc_sel_run || asc_sel_end || asc_sel_start;
  assign pass_start = asc_sel_start;
  assign pass_end = asc_sel_end;

  // A plot whose boundary comes before the next run and new cut takes its
  // boundary along as one item, so the walk takes one cycle per plot.
  assign asc_sel_plot = asc_sel_other && !asc_other_nc && !asc_ptaken_q;
  assign asc_with_bnd = asc_lh_bvalid && (asc_run_end || (asc_key_lb < asc_key_run)) &&
                        (!asc_nc_valid_q || (asc_key_lb < asc_key_nc));
  assign lh_pop = asc_sel_other && !asc_other_nc &&
                  (asc_ptaken_q || !asc_lh_bvalid || asc_with_bnd);

  // Registers with exclusive loads take an explicit next value with the hold
  // as its default, to keep an unknown default out of the reference of the
  // equivalence check.
  reg asc_active_nx;

  always @(*) begin
    asc_active_nx = asc_active_q;
    if (asc_sel_start) begin
      asc_active_nx = 1'b1;
    end else if (asc_sel_end) begin
      asc_active_nx = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_active_q   <= 1'b0;
      asc_ptaken_q   <= 1'b0;
      asc_nc_valid_q <= 1'b0;
      asc_nc_pos_q   <= {PLX_RNG_W{1'b0}};
      asc_nc_kind_q  <= 1'b0;
    end else begin
      asc_active_q <= asc_active_nx;

      if (asc_sel_start) begin
        asc_ptaken_q <= 1'b0;
      end else if (asc_sel_other && !asc_other_nc) begin
        asc_ptaken_q <= !asc_ptaken_q && asc_lh_bvalid && !asc_with_bnd;
      end

      if (asc_sel_start) begin
        asc_nc_valid_q <= 1'b0;
      end else if (asc_sel_run && run_new_cut) begin
        asc_nc_valid_q <= 1'b1;
        asc_nc_pos_q   <= run_hi;
        asc_nc_kind_q  <= run_cut_hi[1];
      end else if (asc_sel_other && asc_other_nc) begin
        asc_nc_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A1 item register
  // ---------------------------------------------------------------------------
  reg asc_valid_s1;
  reg [1:0] asc_item_s1;
  reg asc_pbnd_s1;
  reg [PLX_LE_W-1:0] asc_le_s1;
  reg [PLX_RNG_W-1:0] asc_bpos_s1;
  reg asc_bkind_s1;
  reg [PLX_RNG_W-1:0] asc_rlo_s1;
  reg [PLX_RNG_W-1:0] asc_rhi_s1;
  reg [PLX_RUN_CNT_W-1:0] asc_rcells_s1;
  reg [PLX_RUN_SW_W-1:0] asc_rsw_s1;
  reg [PLX_RUN_SWR_W-1:0] asc_rswr_s1;
  reg [PLX_LVL_W-1:0] asc_rpeak_s1;
  reg [PLX_RNG_W-1:0] asc_rpr_s1;
  reg [1:0] asc_rcut_lo_s1;
  reg [1:0] asc_rcut_hi_s1;
  wire asc_adv_s1;
  wire asc_load_s1;

  assign asc_take = !asc_valid_s1 || asc_adv_s1;
  assign asc_load_s1 = asc_sel_run || asc_sel_other || asc_sel_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_valid_s1 <= 1'b0;
      asc_item_s1  <= ITEM_PLOT;
      asc_pbnd_s1  <= 1'b0;
    end else if (asc_take) begin
      asc_valid_s1 <= asc_load_s1;
      asc_pbnd_s1  <= asc_sel_plot && asc_with_bnd;
      if (asc_sel_run) begin
        asc_item_s1 <= ITEM_RUN;
      end else if (asc_sel_end) begin
        asc_item_s1 <= ITEM_END;
      end else if (asc_sel_other && (asc_other_nc || asc_ptaken_q)) begin
        asc_item_s1 <= ITEM_BND;
      end else begin
        asc_item_s1 <= ITEM_PLOT;
      end
    end
  end

  always @(posedge clk) begin
    if (asc_take) begin
      asc_le_s1      <= lh_entry;
      asc_bpos_s1    <= asc_other_nc ? asc_nc_pos_q : lh_entry[PLX_LE_BPOS_LSB+:PLX_RNG_W];
      asc_bkind_s1   <= asc_other_nc ? asc_nc_kind_q : lh_entry[PLX_LE_BKIND];
      asc_rlo_s1     <= run_lo;
      asc_rhi_s1     <= run_hi;
      asc_rcells_s1  <= run_cells;
      asc_rsw_s1     <= run_sw;
      asc_rswr_s1    <= run_swr;
      asc_rpeak_s1   <= run_peak;
      asc_rpr_s1     <= run_peak_range;
      asc_rcut_lo_s1 <= run_cut_lo;
      asc_rcut_hi_s1 <= run_cut_hi;
    end
  end

  // ===========================================================================
  // A1: component decision, age and extent tests
  // ===========================================================================
  reg cmp_valid_q;
  reg cmp_run_q;
  reg cmp_plot_q;
  reg cmp_live_q;
  reg cmp_pend_q;
  reg cmp_trunc_q;
  reg [PLX_RNG_W-1:0] cmp_max_hi_q;
  reg [PLX_RNG_W-1:0] cmp_max_e_q;
  reg [PLX_ID_W-1:0] cmp_first_id_q;
  reg cmp_first_over_q;
  reg cmp_first_inc_q;
  reg cmp_seal_q;
  reg cmp_seal_bnd_q;
  reg [PLX_RNG_W-1:0] cmp_seal_pos_q;
  reg cmp_seal_kind_q;
  reg asc_bubble_q;

  // list entry fields
  wire [PLX_ID_W-1:0] le_id;
  wire [PLX_RNG_W-1:0] le_lo;
  wire [PLX_RNG_W-1:0] le_hi;
  wire [PLX_AGE_W-1:0] le_age;
  wire [PLX_SEQ_W-1:0] le_first;
  wire le_lazy;

  assign le_id    = asc_le_s1[PLX_LE_ID_LSB+:PLX_ID_W];
  assign le_lo    = asc_le_s1[PLX_LE_LO_LSB+:PLX_RNG_W];
  assign le_hi    = asc_le_s1[PLX_LE_HI_LSB+:PLX_RNG_W];
  assign le_age   = asc_le_s1[PLX_LE_AGE_LSB+:PLX_AGE_W];
  assign le_first = asc_le_s1[PLX_LE_FIRST_LSB+:PLX_SEQ_W];
  assign le_lazy  = asc_le_s1[PLX_LE_LAZY];

  // tests
  wire is_plot;
  wire is_run;
  wire is_bnd;
  wire is_end;
  wire [PLX_SEQ_W:0] age_sum;
  wire [PLX_SEQ_W-1:0] span;
  wire mark;
  wire ageout;
  wire over;
  wire [GAP_W-1:0] reach_e;
  wire [GAP_W-1:0] reach_hi;
  wire p_join;
  wire r_join;
  wire start_new;
  wire trigger;
  wire [1:0] fin_type;
  wire member;
  wire mem_first;
  wire first_close;
  wire own_close;
  wire [PLX_ID_W-1:0] own_id;
  wire [PLX_PFLAGS_W-1:0] own_flags;
  wire run_first;
  wire asc_stall_s1;
  wire ageout_raw;
  wire with_bnd;
  wire seal_own;
  wire slot_bnd;
  wire [PLX_RNG_W-1:0] slot_bpos;
  wire slot_bkind;

  assign is_plot = asc_valid_s1 && (asc_item_s1 == ITEM_PLOT);
  assign is_run = asc_valid_s1 && (asc_item_s1 == ITEM_RUN);
  assign is_bnd = asc_valid_s1 && (asc_item_s1 == ITEM_BND);
  assign is_end = asc_valid_s1 && (asc_item_s1 == ITEM_END);

  assign mark = le_lazy || ((le_age == {PLX_AGE_W{1'b0}}) && prev_inc);
  assign age_sum = {{(PLX_SEQ_W + 1 - PLX_AGE_W) {1'b0}}, le_age} + {1'b0, sw_elapsed};
  assign ageout_raw  = is_plot && (age_sum > ({{(PLX_SEQ_W + 1 - PLX_GAP_AZ_W) {1'b0}}, cfg_gap_az} + 1'b1));

  // A component ended by a boundary that rode with its last plot is sealed
  // until the next item finishes it. A plot that ages out behind a sealed
  // component becomes a sealed component of its own and closes at its
  // finish, which keeps the two closes apart and in stream order.
  assign ageout = ageout_raw && !cmp_seal_q;
  assign with_bnd = is_plot && asc_pbnd_s1;
  assign span = sw_seq - le_first;
  assign over = (span >= {{(PLX_SEQ_W - PLX_EXT_AZ_W) {1'b0}}, cfg_ext_az});

  assign reach_e = {2'b00, cmp_max_e_q} + {{(GAP_W - PLX_GAP_R_W) {1'b0}}, cfg_gap_r} + 1'b1;
  assign reach_hi = {2'b00, cmp_max_hi_q} + {{(GAP_W - PLX_GAP_R_W) {1'b0}}, cfg_gap_r} + 1'b1;
  assign p_join = cmp_valid_q && cmp_run_q && !cmp_seal_q && ({2'b00, le_lo} <= reach_e);
  assign r_join = cmp_valid_q && cmp_plot_q && !cmp_seal_q && ({2'b00, asc_rlo_s1} <= reach_hi);

  assign start_new = (is_plot && !ageout && !p_join) || (is_run && !r_join);
  assign trigger = cmp_valid_q && (start_new || is_bnd || is_end);
  assign fin_type = !cmp_run_q ? FIN_AGE : (cmp_live_q ? FIN_EXT : FIN_NEW);
  assign member = is_plot && !ageout && (!p_join || !over);
  assign mem_first = member && (start_new || !cmp_live_q);
  assign run_first = is_run && (!r_join || !cmp_run_q);
  assign first_close = is_run && r_join && !cmp_run_q && cmp_pend_q && cmp_first_over_q;

  // The sealed boundary goes down with the finish that it waited for. A
  // boundary item behind it belongs to its group and is dropped.
  assign seal_own = cmp_seal_q && cmp_seal_bnd_q;
  assign slot_bnd = (trigger && seal_own) || (is_bnd && !seal_own) ||
                    (with_bnd && ageout && !cmp_valid_q);
  assign slot_bpos = seal_own ? cmp_seal_pos_q : asc_bpos_s1;
  assign slot_bkind = seal_own ? cmp_seal_kind_q : asc_bkind_s1;

  // at most one close per item
  assign own_close = ageout || (is_plot && p_join && over) || first_close;
  assign own_id = first_close ? cmp_first_id_q : le_id;
  assign own_flags   = first_close ?
      ({{(PLX_PFLAGS_W - 1) {1'b0}}, cmp_first_inc_q} << PLX_PF_INCOMPLETE) |
      ({{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} << PLX_PF_TRUNCATED) :
      ({{(PLX_PFLAGS_W - 1) {1'b0}}, mark} << PLX_PF_INCOMPLETE) |
      ({{(PLX_PFLAGS_W - 1) {1'b0}}, !ageout} << PLX_PF_TRUNCATED);

  // The store port goes to the write stage first. An extending component
  // leaves one empty slot behind it for a possible split close.
  assign asc_stall_s1 = asc_bubble_q || (member && st_busy);
  assign asc_adv_s1 = asc_valid_s1 && !asc_stall_s1;
  assign st_rd = member && !asc_stall_s1;
  assign st_rd_id = le_id;

  reg cmp_plot_nx;

  always @(*) begin
    cmp_plot_nx = cmp_plot_q;
    if (asc_adv_s1 && !(is_bnd || is_end) && !ageout) begin
      if (start_new && is_plot) begin
        cmp_plot_nx = 1'b1;
      end else if (start_new) begin
        cmp_plot_nx = 1'b0;
      end else if (is_plot && p_join) begin
        cmp_plot_nx = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q      <= 1'b0;
      cmp_run_q        <= 1'b0;
      cmp_plot_q       <= 1'b0;
      cmp_live_q       <= 1'b0;
      cmp_pend_q       <= 1'b0;
      cmp_trunc_q      <= 1'b0;
      cmp_max_hi_q     <= {PLX_RNG_W{1'b0}};
      cmp_max_e_q      <= {PLX_RNG_W{1'b0}};
      cmp_first_id_q   <= {PLX_ID_W{1'b0}};
      cmp_first_over_q <= 1'b0;
      cmp_first_inc_q  <= 1'b0;
      asc_bubble_q     <= 1'b0;
    end else begin
      cmp_plot_q   <= cmp_plot_nx;
      asc_bubble_q <= asc_adv_s1 && trigger && (fin_type == FIN_EXT);
      if (asc_adv_s1) begin
        if (is_bnd || is_end) begin
          cmp_valid_q <= 1'b0;
        end else if (ageout) begin
          cmp_valid_q <= cmp_valid_q;
        end else if (start_new && is_plot) begin
          cmp_valid_q      <= 1'b1;
          cmp_run_q        <= 1'b0;
          cmp_live_q       <= 1'b1;
          cmp_pend_q       <= 1'b1;
          cmp_trunc_q      <= 1'b0;
          cmp_max_hi_q     <= le_hi;
          cmp_first_id_q   <= le_id;
          cmp_first_over_q <= over;
          cmp_first_inc_q  <= mark;
        end else if (start_new) begin
          cmp_valid_q <= 1'b1;
          cmp_run_q   <= 1'b1;
          cmp_live_q  <= 1'b0;
          cmp_pend_q  <= 1'b0;
          cmp_trunc_q <= 1'b0;
          cmp_max_e_q <= asc_rhi_s1;
        end else if (is_plot && p_join) begin
          if (!cmp_plot_q || (le_hi > cmp_max_hi_q)) begin
            cmp_max_hi_q <= le_hi;
          end
          if (over) begin
            cmp_trunc_q <= 1'b1;
          end else begin
            cmp_live_q <= 1'b1;
          end
        end else if (is_run) begin
          cmp_run_q  <= 1'b1;
          cmp_pend_q <= 1'b0;
          if (!cmp_run_q || (asc_rhi_s1 > cmp_max_e_q)) begin
            cmp_max_e_q <= asc_rhi_s1;
          end
          if (first_close) begin
            cmp_live_q  <= 1'b0;
            cmp_trunc_q <= 1'b1;
          end
        end
      end
    end
  end

  // seal of the current component
  reg cmp_seal_nx;
  reg cmp_seal_bnd_nx;
  reg cmp_seal_load;

  always @(*) begin
    cmp_seal_nx = cmp_seal_q;
    cmp_seal_bnd_nx = cmp_seal_bnd_q;
    cmp_seal_load = 1'b0;
    if (asc_adv_s1) begin
      if (with_bnd && (!ageout || (cmp_valid_q && !cmp_seal_q))) begin
        cmp_seal_nx = 1'b1;
        cmp_seal_bnd_nx = 1'b1;
        cmp_seal_load = 1'b1;
      end else if (is_plot && cmp_seal_q && ageout_raw) begin
        cmp_seal_nx = 1'b1;
        cmp_seal_bnd_nx = 1'b0;
      end else if (trigger || is_end) begin
        cmp_seal_nx = 1'b0;
        cmp_seal_bnd_nx = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_seal_q      <= 1'b0;
      cmp_seal_bnd_q  <= 1'b0;
      cmp_seal_pos_q  <= {PLX_RNG_W{1'b0}};
      cmp_seal_kind_q <= 1'b0;
    end else begin
      cmp_seal_q     <= cmp_seal_nx;
      cmp_seal_bnd_q <= cmp_seal_bnd_nx;
      if (cmp_seal_load) begin
        cmp_seal_pos_q  <= asc_bpos_s1;
        cmp_seal_kind_q <= asc_bkind_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A2 item register
  // ---------------------------------------------------------------------------
  reg asc_run_s2;
  reg asc_run_first_s2;
  reg asc_bnd_s2;
  reg asc_end_s2;
  reg asc_mem_s2;
  reg asc_mem_first_s2;
  reg asc_cls_s2;
  reg [PLX_ID_W-1:0] asc_cls_id_s2;
  reg [PLX_PFLAGS_W-1:0] asc_cls_flags_s2;
  reg asc_fin_s2;
  reg [1:0] asc_fin_type_s2;
  reg asc_fin_trunc_s2;
  reg [PLX_ID_W-1:0] asc_id_s2;
  reg [PLX_RNG_W-1:0] asc_lo_s2;
  reg [PLX_RNG_W-1:0] asc_hi_s2;
  reg [PLX_AGE_W-1:0] asc_age_s2;
  reg asc_mark_s2;
  reg [PLX_RNG_W-1:0] asc_bpos_s2;
  reg asc_bkind_s2;
  reg [PLX_RNG_W-1:0] asc_rlo_s2;
  reg [PLX_RNG_W-1:0] asc_rhi_s2;
  reg [PLX_RUN_CNT_W-1:0] asc_rcells_s2;
  reg [PLX_RUN_SW_W-1:0] asc_rsw_s2;
  reg [PLX_RUN_SWR_W-1:0] asc_rswr_s2;
  reg [PLX_LVL_W-1:0] asc_rpeak_s2;
  reg [PLX_RNG_W-1:0] asc_rpr_s2;
  reg [PLX_PFLAGS_W-1:0] asc_rflags_s2;

  // cut kinds at both ends become plot flags
  wire [PLX_PFLAGS_W-1:0] run_flags;
  wire [PLX_PFLAGS_W-1:0] cut_lo_flag;
  wire [PLX_PFLAGS_W-1:0] cut_hi_flag;

  assign cut_lo_flag = !asc_rcut_lo_s1[0] ? {PLX_PFLAGS_W{1'b0}} :
      ({{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} <<
       ((asc_rcut_lo_s1[1] == PLX_CUT_EXTENT) ? PLX_PF_TRUNCATED : PLX_PF_SPLIT));
  assign cut_hi_flag = !asc_rcut_hi_s1[0] ? {PLX_PFLAGS_W{1'b0}} :
      ({{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} <<
       ((asc_rcut_hi_s1[1] == PLX_CUT_EXTENT) ? PLX_PF_TRUNCATED : PLX_PF_SPLIT));
  assign run_flags = cut_lo_flag | cut_hi_flag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_run_s2       <= 1'b0;
      asc_run_first_s2 <= 1'b0;
      asc_bnd_s2       <= 1'b0;
      asc_end_s2       <= 1'b0;
      asc_mem_s2       <= 1'b0;
      asc_mem_first_s2 <= 1'b0;
      asc_cls_s2       <= 1'b0;
      asc_fin_s2       <= 1'b0;
      asc_fin_type_s2  <= FIN_AGE;
      asc_fin_trunc_s2 <= 1'b0;
    end else begin
      asc_run_s2       <= asc_adv_s1 && is_run;
      asc_run_first_s2 <= asc_adv_s1 && run_first;
      asc_bnd_s2       <= asc_adv_s1 && slot_bnd;
      asc_end_s2       <= asc_adv_s1 && is_end;
      asc_mem_s2       <= asc_adv_s1 && member;
      asc_mem_first_s2 <= asc_adv_s1 && mem_first;
      asc_cls_s2       <= asc_adv_s1 && own_close;
      asc_fin_s2       <= asc_adv_s1 && trigger;
      asc_fin_type_s2  <= fin_type;
      asc_fin_trunc_s2 <= cmp_trunc_q;
    end
  end

  always @(posedge clk) begin
    asc_cls_id_s2    <= own_id;
    asc_cls_flags_s2 <= own_flags;
    asc_id_s2        <= le_id;
    asc_lo_s2        <= le_lo;
    asc_hi_s2        <= le_hi;
    asc_age_s2       <= le_age;
    asc_mark_s2      <= mark;
    asc_bpos_s2      <= slot_bpos;
    asc_bkind_s2     <= slot_bkind;
    asc_rlo_s2       <= asc_rlo_s1;
    asc_rhi_s2       <= asc_rhi_s1;
    asc_rcells_s2    <= asc_rcells_s1;
    asc_rsw_s2       <= asc_rsw_s1;
    asc_rswr_s2      <= asc_rswr_s1;
    asc_rpeak_s2     <= asc_rpeak_s1;
    asc_rpr_s2       <= asc_rpr_s1;
    asc_rflags_s2    <= run_flags;
  end

  // ===========================================================================
  // A2 and A3: accumulators
  // ===========================================================================
  pk_plx_asc_acc #(
      .PLOT_MAX(PLOT_MAX)
  ) u_acc (
      .clk             (clk),
      .sw_seq          (sw_seq),
      .sw_az           (sw_az),
      .st_rdata        (st_rdata),
      .asc_mem_s2      (asc_mem_s2),
      .asc_mem_first_s2(asc_mem_first_s2),
      .asc_id_s2       (asc_id_s2),
      .asc_lo_s2       (asc_lo_s2),
      .asc_hi_s2       (asc_hi_s2),
      .asc_age_s2      (asc_age_s2),
      .asc_mark_s2     (asc_mark_s2),
      .asc_run_s2      (asc_run_s2),
      .asc_run_first_s2(asc_run_first_s2),
      .asc_rlo_s2      (asc_rlo_s2),
      .asc_rhi_s2      (asc_rhi_s2),
      .asc_rcells_s2   (asc_rcells_s2),
      .asc_rsw_s2      (asc_rsw_s2),
      .asc_rswr_s2     (asc_rswr_s2),
      .asc_rpeak_s2    (asc_rpeak_s2),
      .asc_rpr_s2      (asc_rpr_s2),
      .asc_rflags_s2   (asc_rflags_s2),
      .free_id_s3      (free_id_s3),
      .mem_x_s3        (mem_x_s3),
      .mem_neg_s3      (mem_neg_s3),
      .mem_mag_s3      (mem_mag_s3),
      .mem_swa_s3      (mem_swa_s3),
      .fin_entry_s3    (fin_entry_s3),
      .fin_id_s3       (fin_id_s3),
      .fin_lo_s3       (fin_lo_s3),
      .fin_hi_s3       (fin_hi_s3),
      .fin_age_s3      (fin_age_s3),
      .fin_lazy_s3     (fin_lazy_s3),
      .fin_neg_s3      (fin_neg_s3),
      .fin_mag_s3      (fin_mag_s3),
      .fin_rn_s3       (fin_rn_s3),
      .fin_rsw_s3      (fin_rsw_s3),
      .fin_rswr_s3     (fin_rswr_s3),
      .fin_rlo_s3      (fin_rlo_s3),
      .fin_rhi_s3      (fin_rhi_s3),
      .fin_rq_s3       (fin_rq_s3),
      .fin_rqr_s3      (fin_rqr_s3),
      .fin_rflags_s3   (fin_rflags_s3)
  );

  // ---------------------------------------------------------------------------
  // A3 register: slot events
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnd_s3       <= 1'b0;
      end_s3       <= 1'b0;
      cls_s3       <= 1'b0;
      free_s3      <= 1'b0;
      mem_s3       <= 1'b0;
      mem_first_s3 <= 1'b0;
      fin_s3       <= 1'b0;
      fin_type_s3  <= FIN_AGE;
      fin_trunc_s3 <= 1'b0;
    end else begin
      bnd_s3       <= asc_bnd_s2;
      end_s3       <= asc_end_s2;
      cls_s3       <= asc_cls_s2;
      free_s3      <= asc_mem_s2 && !asc_mem_first_s2;
      mem_s3       <= asc_mem_s2;
      mem_first_s3 <= asc_mem_first_s2;
      fin_s3       <= asc_fin_s2;
      fin_type_s3  <= asc_fin_type_s2;
      fin_trunc_s3 <= asc_fin_trunc_s2;
    end
  end

  always @(posedge clk) begin
    bnd_pos_s3   <= asc_bpos_s2;
    bnd_kind_s3  <= asc_bkind_s2;
    cls_id_s3    <= asc_cls_id_s2;
    cls_flags_s3 <= asc_cls_flags_s2;
  end

endmodule
