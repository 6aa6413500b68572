// =============================================================================
// tb_pk_plx_asc.sv : association unit testbench
// =============================================================================

module tb;

  parameter PLOT_MAX = 256;

  `include "pk_plx_defs.vh"

  localparam NF = 17;
  localparam RSW_W = PLX_RNG_W + PLX_LVL_W;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic run_valid = 1'b0;
  logic [1:0] run_kind = 2'd0;
  logic [PLX_RNG_W-1:0] run_lo = '0;
  logic [PLX_RNG_W-1:0] run_hi = '0;
  logic [PLX_RUN_CNT_W-1:0] run_cells = '0;
  logic [PLX_RUN_SW_W-1:0] run_sw = '0;
  logic [PLX_RUN_SWR_W-1:0] run_swr = '0;
  logic [PLX_LVL_W-1:0] run_peak = '0;
  logic [PLX_RNG_W-1:0] run_peak_range = '0;
  logic [1:0] run_cut_lo = '0;
  logic [1:0] run_cut_hi = '0;
  logic run_new_cut = 1'b0;
  logic run_incomplete = 1'b0;
  logic asc_run_ready;
  logic [PLX_SEQ_W-1:0] in_sw_seq = '0;
  logic [PLX_AZ_W-1:0] in_sw_az = '0;
  logic [PLX_TIME_W-1:0] in_sw_time = '0;
  logic [PLX_SEQ_W-1:0] in_sw_elapsed = '0;
  logic [PLX_GAP_R_W-1:0] in_cfg_gap_r = '0;
  logic [PLX_GAP_AZ_W-1:0] in_cfg_gap_az = '0;
  logic [PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop = '0;
  logic [PLX_EXT_AZ_W-1:0] in_cfg_ext_az = '0;
  logic [PLX_MIN_CELLS_W-1:0] in_cfg_min_cells = '0;
  logic [PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps = '0;
  logic in_flush = 1'b0;
  logic asc_flush_done;
  logic asc_pass_done;
  logic asc_bq_loaded;
  logic asc_bq_valid;
  logic [PLX_RNG_W-1:0] asc_bq_pos;
  logic asc_bq_kind;
  logic run_bq_pop = 1'b0;
  logic asc_cq_push;
  logic fin_cq_full;
  logic [PLX_ID_W-1:0] asc_cq_id;
  logic [PLX_LOST_W-1:0] asc_cq_lost;
  logic [PLX_MIN_CELLS_W-1:0] asc_cq_min_cells;
  logic [PLX_MIN_SWEEPS_W-1:0] asc_cq_min_sweeps;
  logic [PLX_PFLAGS_W-1:0] asc_cq_flags;
  logic fin_st_rd = 1'b0;
  logic [PLX_ID_W-1:0] fin_st_id = '0;
  logic asc_st_gnt;
  logic asc_st_rvalid;
  logic [PLX_ST_W-1:0] asc_st_rdata;
  logic fin_id_free = 1'b0;
  logic [PLX_ID_W-1:0] fin_id = '0;
  logic asc_id_ready;
  logic [PLX_OPEN_W-1:0] asc_open;
  logic asc_plot_full;
  logic asc_dropped;

  pk_plx_asc #(
      .PLOT_MAX(PLOT_MAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_valid        (run_valid),
      .run_kind         (run_kind),
      .run_lo           (run_lo),
      .run_hi           (run_hi),
      .run_cells        (run_cells),
      .run_sw           (run_sw),
      .run_swr          (run_swr),
      .run_peak         (run_peak),
      .run_peak_range   (run_peak_range),
      .run_cut_lo       (run_cut_lo),
      .run_cut_hi       (run_cut_hi),
      .run_new_cut      (run_new_cut),
      .run_incomplete   (run_incomplete),
      .asc_run_ready    (asc_run_ready),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_flush         (in_flush),
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .asc_bq_loaded    (asc_bq_loaded),
      .asc_bq_valid     (asc_bq_valid),
      .asc_bq_pos       (asc_bq_pos),
      .asc_bq_kind      (asc_bq_kind),
      .run_bq_pop       (run_bq_pop),
      .asc_cq_push      (asc_cq_push),
      .fin_cq_full      (fin_cq_full),
      .asc_cq_id        (asc_cq_id),
      .asc_cq_lost      (asc_cq_lost),
      .asc_cq_min_cells (asc_cq_min_cells),
      .asc_cq_min_sweeps(asc_cq_min_sweeps),
      .asc_cq_flags     (asc_cq_flags),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (asc_st_gnt),
      .asc_st_rvalid    (asc_st_rvalid),
      .asc_st_rdata     (asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (asc_id_ready),
      .asc_open         (asc_open),
      .asc_plot_full    (asc_plot_full),
      .asc_dropped      (asc_dropped)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  byte kinds[$];
  logic [63:0] vals[$];
  logic [63:0] expect_c[$];
  int errors = 0;
  int seed = 1;
  int stall_pct = 30;
  int file_plot_max = -1;
  logic [63:0] final_full;
  logic [63:0] final_open;

  task automatic load(input string path);
    int fd;
    int n;
    string line;
    byte kind;
    logic [63:0] f[NF];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 1 || line[0] == "#" || line[0] == "\n") continue;
      kind = line[0];
      for (int k = 0; k < NF; k++) f[k] = '0;
      n = $sscanf(
          line.substr(
              2, line.len() - 1
          ),
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15],
          f[16]
      );
      if (kind == "P") begin
        file_plot_max = int'(f[0]);
      end else if (kind == "C") begin
        if (n != NF) $fatal(1, "short close line: %s", line);
        for (int k = 0; k < NF; k++) expect_c.push_back(f[k]);
      end else if (kind == "X") begin
        final_full = f[0];
        final_open = f[1];
      end else if (kind == "S" || kind == "B" || kind == "R" || kind == "E" || kind == "F") begin
        kinds.push_back(kind);
        for (int k = 0; k < NF; k++) vals.push_back(f[k]);
      end else begin
        $fatal(1, "unparsed line: %s", line);
      end
    end
    $fclose(fd);
    if (file_plot_max != PLOT_MAX) begin
      $fatal(1, "vectors are for PLOT_MAX %0d, testbench has %0d", file_plot_max, PLOT_MAX);
    end
  endtask

  task automatic fail(input string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic logic [63:0] v(int item, int k);
    return vals[item*NF+k];
  endfunction

  // ---------------------------------------------------------------------------
  // Event monitors
  // ---------------------------------------------------------------------------
  int passes_done = 0;
  int flushes_done = 0;
  int plot_full_count = 0;
  int drops = 0;
  logic [PLX_ID_W-1:0] cq_id[$];
  logic [PLX_PFLAGS_W-1:0] cq_flags[$];
  logic [PLX_LOST_W-1:0] cq_lost[$];
  logic [PLX_MIN_CELLS_W-1:0] cq_min_cells[$];
  logic [PLX_MIN_SWEEPS_W-1:0] cq_min_sweeps[$];

  assign fin_cq_full = (cq_id.size() >= PLOT_MAX);

  always @(posedge clk) begin
    if (asc_pass_done) passes_done++;
    if (asc_flush_done) flushes_done++;
    if (asc_plot_full) plot_full_count++;
    if (asc_dropped) drops++;
    if (asc_cq_push) begin
      cq_id.push_back(asc_cq_id);
      cq_flags.push_back(asc_cq_flags);
      cq_lost.push_back(asc_cq_lost);
      cq_min_cells.push_back(asc_cq_min_cells);
      cq_min_sweeps.push_back(asc_cq_min_sweeps);
    end
  end

  // ---------------------------------------------------------------------------
  // Report side: close queue, store reads and id returns
  // ---------------------------------------------------------------------------
  int closes_checked = 0;

  task automatic check_close(input logic [PLX_ST_W-1:0] entry, input logic [PLX_PFLAGS_W-1:0] add,
                             input logic [PLX_MIN_CELLS_W-1:0] min_cells,
                             input logic [PLX_MIN_SWEEPS_W-1:0] min_sweeps);
    logic [63:0] got[NF];
    int base;
    string names[NF] = '{
        "n",
        "sw",
        "swr",
        "swa",
        "rmin",
        "rmax",
        "first",
        "az_first",
        "last",
        "az_last",
        "peak",
        "peak_range",
        "peak_az",
        "time",
        "flags",
        "min_cells",
        "min_sweeps"
    };
    got[0] = 64'(entry[PLX_ST_N_LSB+:PLX_CNT_W]);
    got[1] = 64'(entry[PLX_ST_SW_LSB+:PLX_SW_W]);
    got[2] = 64'(entry[PLX_ST_SWR_LSB+:PLX_SWR_W]);
    got[3] = 64'(entry[PLX_ST_SWA_LSB+:PLX_SWA_W]);
    got[4] = 64'(entry[PLX_ST_RMIN_LSB+:PLX_RNG_W]);
    got[5] = 64'(entry[PLX_ST_RMAX_LSB+:PLX_RNG_W]);
    got[6] = 64'(entry[PLX_ST_FIRST_LSB+:PLX_SEQ_W]);
    got[7] = 64'(entry[PLX_ST_AZ_FIRST_LSB+:PLX_AZ_W]);
    got[8] = 64'(entry[PLX_ST_LAST_LSB+:PLX_SEQ_W]);
    got[9] = 64'(entry[PLX_ST_AZ_LAST_LSB+:PLX_AZ_W]);
    got[10] = 64'(entry[PLX_ST_PEAK_LSB+:PLX_LVL_W]);
    got[11] = 64'(entry[PLX_ST_PEAK_R_LSB+:PLX_RNG_W]);
    got[12] = 64'(entry[PLX_ST_PEAK_AZ_LSB+:PLX_AZ_W]);
    got[13] = entry[PLX_ST_TIME_LSB+:PLX_TIME_W];
    got[14] = 64'(entry[PLX_ST_FLAGS_LSB+:PLX_PFLAGS_W] | add);
    got[15] = 64'(min_cells);
    got[16] = 64'(min_sweeps);
    base = closes_checked * NF;
    if (base + NF > expect_c.size()) begin
      fail($sformatf("close %0d is not expected", closes_checked));
    end else begin
      for (int k = 0; k < NF; k++) begin
        if (got[k] !== expect_c[base+k]) begin
          fail(
              $sformatf(
              "close %0d: %s is %h, expected %h", closes_checked, names[k], got[k], expect_c[base+k]
              ));
        end
      end
    end
    closes_checked++;
  endtask

  initial begin : report_side
    logic [PLX_ID_W-1:0] id;
    logic [PLX_PFLAGS_W-1:0] add;
    logic [PLX_MIN_CELLS_W-1:0] min_cells;
    logic [PLX_MIN_SWEEPS_W-1:0] min_sweeps;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (cq_id.size() == 0 || ($urandom_range(99) < stall_pct)) continue;
      id = cq_id[0];
      add = cq_flags[0];
      min_cells = cq_min_cells[0];
      min_sweeps = cq_min_sweeps[0];
      if (cq_lost[0] != 0) begin
        fail($sformatf("close with lost count %0d, no drop expected", cq_lost[0]));
      end
      fin_st_rd = 1'b1;
      fin_st_id = id;
      #1;
      while (!asc_st_gnt) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      fin_st_rd = 1'b0;
      if (!asc_st_rvalid) begin
        fail($sformatf("no store data one cycle after the grant"));
      end
      void'(cq_id.pop_front());
      void'(cq_flags.pop_front());
      void'(cq_lost.pop_front());
      void'(cq_min_cells.pop_front());
      void'(cq_min_sweeps.pop_front());
      check_close(asc_st_rdata, add, min_cells, min_sweeps);
      fin_id_free = 1'b1;
      fin_id = id;
      #1;
      while (!asc_id_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      fin_id_free = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Item driver
  // ---------------------------------------------------------------------------
  task automatic send(input logic [1:0] kind);
    int guard = 0;
    run_valid = 1'b1;
    run_kind  = kind;
    #1;
    while (!asc_run_ready) begin
      @(negedge clk);
      #1;
      guard++;
      if (guard > 100000) $fatal(1, "run item not taken after %0d cycles", guard);
    end
    @(negedge clk);
    run_valid = 1'b0;
    while ($urandom_range(99) < stall_pct) @(negedge clk);
  endtask

  // the run builder takes no detection before the boundary head is loaded
  task automatic wait_loaded();
    int guard = 0;
    #1;
    while (!asc_bq_loaded) begin
      @(negedge clk);
      #1;
      guard++;
      if (guard > 100) $fatal(1, "boundary head not loaded after START");
    end
  endtask

  task automatic wait_count(ref int count, input int target, input string what);
    int guard = 0;
    while (count < target) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "no %s after %0d cycles", what, guard);
    end
  endtask

  initial begin : driver
    string path;
    static int item = 0;
    static int passes = 0;
    static int flushes = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($urandom(seed));
    load(path);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    while (item < kinds.size()) begin
      case (kinds[item])
        "S": begin
          wait_count(passes_done, passes, "pass end");
          wait_count(flushes_done, flushes, "flush end");
          in_sw_seq         = v(item, 0);
          in_sw_az          = v(item, 1);
          in_sw_time        = v(item, 2);
          in_sw_elapsed     = v(item, 3);
          in_cfg_gap_r      = v(item, 4);
          in_cfg_gap_az     = v(item, 5);
          in_cfg_split_drop = v(item, 6);
          in_cfg_ext_az     = v(item, 7);
          in_cfg_min_cells  = v(item, 8);
          in_cfg_min_sweeps = v(item, 9);
          send(2'd0);
          wait_loaded();
          if (item + 1 < kinds.size() && kinds[item+1] != "B" && asc_bq_valid) begin
            fail($sformatf("boundary queue holds a boundary, none expected"));
          end
        end
        "B": begin
          // the run builder's view of the live boundaries
          if (!asc_bq_valid || asc_bq_pos != v(item, 0) || asc_bq_kind != v(item, 1)) begin
            fail($sformatf(
                 "boundary queue head %0b %0d/%0d, expected %0d/%0d",
                 asc_bq_valid,
                 asc_bq_pos,
                 asc_bq_kind,
                 v(
                     item, 0
                 ),
                 v(
                     item, 1
                 )
                 ));
          end
          run_bq_pop = 1'b1;
          @(negedge clk);
          run_bq_pop = 1'b0;
          if (item + 1 < kinds.size() && kinds[item+1] != "B") begin
            #1;
            if (asc_bq_valid) begin
              fail($sformatf("boundary queue holds more boundaries than expected"));
            end
          end
        end
        "R": begin
          run_lo         = v(item, 0);
          run_hi         = v(item, 1);
          run_cells      = v(item, 2);
          run_sw         = v(item, 3);
          run_swr        = v(item, 4);
          run_peak       = v(item, 5);
          run_peak_range = v(item, 6);
          run_cut_lo     = v(item, 7);
          run_cut_hi     = v(item, 8);
          run_new_cut    = v(item, 9);
          send(2'd1);
        end
        "E": begin
          run_incomplete = v(item, 0);
          send(2'd2);
          passes++;
        end
        "F": begin
          wait_count(passes_done, passes, "pass end");
          wait_count(flushes_done, flushes, "flush end");
          in_flush = 1'b1;
          @(negedge clk);
          in_flush = 1'b0;
          flushes++;
        end
        default: $fatal(1, "bad item");
      endcase
      item++;
    end

    wait_count(passes_done, passes, "pass end");
    wait_count(flushes_done, flushes, "flush end");
    begin
      static int guard = 0;
      while (cq_id.size() != 0 || fin_st_rd || fin_id_free) begin
        @(negedge clk);
        guard++;
        if (guard > 100000) $fatal(1, "close queue does not drain");
      end
    end
    repeat (10) @(negedge clk);

    if (closes_checked * NF != expect_c.size()) begin
      fail($sformatf("%0d closes, expected %0d", closes_checked, expect_c.size() / NF));
    end
    if (64'(plot_full_count) != final_full) begin
      fail($sformatf("%0d plots not started, expected %0d", plot_full_count, final_full));
    end
    if (64'(asc_open) != final_open) begin
      fail($sformatf("%0d open plots at the end, expected %0d", asc_open, final_open));
    end
    if (drops != 0) begin
      fail($sformatf("%0d closes dropped", drops));
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", path, errors);
    $display("PASS %s: %0d passes, %0d closes", path, passes, closes_checked);
    $finish;
  end

endmodule
