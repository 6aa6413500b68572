// =============================================================================
// pk_ing_bank.v : sweep buffer banks, ownership and descriptors
// =============================================================================

module pk_ing_bank #(
    parameter BUF_DEPTH = 4096
) (
    clk,
    rst_n,
    ing_claim_s0,
    ing_claim_bank_s0,
    ing_len_s0,
    ing_m_s0,
    ing_time_s0,
    ing_azim_s0,
    ing_tag_s0,
    ing_flags_s0,
    ing_flag_set_s0,
    ing_flag_bank_s0,
    ing_discard,
    ing_discard_bank,
    ing_rd_req_s1,
    ing_rd_bank_s1,
    ing_rd_addr_s1,
    ing_rd_data_s3,
    ing_wr_s4,
    ing_wr_bank_s4,
    ing_wr_addr_s4,
    ing_wr_data_s4,
    ing_wr_sat_s4,
    ing_commit_claim_s4,
    ing_commit_claim_bank_s4,
    ing_commit_done_s4,
    ing_commit_done_bank_s4,
    win_take,
    win_release,
    win_rd_en,
    win_rd_addr,
    ing_desc_valid,
    ing_desc_bank,
    ing_desc_len,
    ing_desc_m,
    ing_desc_time,
    ing_desc_azim,
    ing_desc_seq,
    ing_desc_flags,
    ing_desc_tag,
    ing_rd_data,
    ing_bank_state
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------
  localparam ADDR_W = (BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1;
  localparam MARK_W = ADDR_W + 1;
  localparam BANKS = 2;
  localparam STATE_W = 2;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // group start, at the header's acceptance
  input wire ing_claim_s0;
  input wire ing_claim_bank_s0;
  input wire [PK_LEN_W-1:0] ing_len_s0;
  input wire [PK_M_W-1:0] ing_m_s0;
  input wire [PK_TIME_W-1:0] ing_time_s0;
  input wire [PK_AZ_W-1:0] ing_azim_s0;
  input wire ing_tag_s0;
  input wire [PK_FLAGS_W-1:0] ing_flags_s0;
  input wire [PK_FLAGS_W-1:0] ing_flag_set_s0;
  input wire ing_flag_bank_s0;
  input wire ing_discard;
  input wire ing_discard_bank;

  // integrator read and write
  input wire ing_rd_req_s1;
  input wire ing_rd_bank_s1;
  input wire [ADDR_W-1:0] ing_rd_addr_s1;
  output reg [PK_POW_W-1:0] ing_rd_data_s3;
  input wire ing_wr_s4;
  input wire ing_wr_bank_s4;
  input wire [ADDR_W-1:0] ing_wr_addr_s4;
  input wire [PK_POW_W-1:0] ing_wr_data_s4;
  input wire ing_wr_sat_s4;
  input wire ing_commit_claim_s4;
  input wire ing_commit_claim_bank_s4;
  input wire ing_commit_done_s4;
  input wire ing_commit_done_bank_s4;

  // detector
  input wire win_take;
  input wire win_release;
  input wire win_rd_en;
  input wire [ADDR_W-1:0] win_rd_addr;
  output wire ing_desc_valid;
  output wire ing_desc_bank;
  output wire [PK_LEN_W-1:0] ing_desc_len;
  output wire [PK_M_W-1:0] ing_desc_m;
  output wire [PK_TIME_W-1:0] ing_desc_time;
  output wire [PK_AZ_W-1:0] ing_desc_azim;
  output wire [PK_SEQ_W-1:0] ing_desc_seq;
  output wire [PK_FLAGS_W-1:0] ing_desc_flags;
  output wire ing_desc_tag;
  output reg [PK_POW_W-1:0] ing_rd_data;
  output wire [BANKS*STATE_W-1:0] ing_bank_state;

  // -------------------------------------------------------------------------
  // Per-bank views
  // -------------------------------------------------------------------------
  wire [BANKS-1:0] ing_ready;
  wire [BANKS-1:0] ing_det_rd;
  wire [BANKS-1:0] ing_int_rd;
  wire [BANKS*PK_POW_W-1:0] ing_ram_rdata;
  wire [BANKS*PK_LEN_W-1:0] ing_len_all;
  wire [BANKS*PK_M_W-1:0] ing_m_all;
  wire [BANKS*PK_TIME_W-1:0] ing_time_all;
  wire [BANKS*PK_AZ_W-1:0] ing_azim_all;
  wire [BANKS*PK_SEQ_W-1:0] ing_seq_all;
  wire [BANKS*PK_FLAGS_W-1:0] ing_flags_all;
  wire [BANKS-1:0] ing_tag_all;

  reg ing_head_q;
  reg [PK_SEQ_W-1:0] ing_seq_q;

  // -------------------------------------------------------------------------
  // Banks
  // -------------------------------------------------------------------------
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [0:0] ID = b;

      reg [STATE_W-1:0] bank_state_q;
      reg [MARK_W-1:0] bank_mark_q;
      reg [PK_LEN_W-1:0] bank_len_q;
      reg [PK_M_W-1:0] bank_m_q;
      reg [PK_TIME_W-1:0] bank_time_q;
      reg [PK_AZ_W-1:0] bank_azim_q;
      reg [PK_SEQ_W-1:0] bank_seq_q;
      reg [PK_FLAGS_W-1:0] bank_flags_q;
      reg bank_tag_q;

      wire bank_claim_dec;
      wire bank_claim_commit;
      wire bank_done_commit;
      wire bank_discard;
      wire bank_take;
      wire bank_release;
      wire bank_int_wr;
      wire bank_det_own;
      wire bank_det_hit;
      wire bank_int_hit;
      wire [PK_FLAGS_W-1:0] bank_flag_or;

      assign bank_claim_dec    = ing_claim_s0 && (ing_claim_bank_s0 == ID);
      assign bank_claim_commit = ing_commit_claim_s4 && (ing_commit_claim_bank_s4 == ID);
      assign bank_done_commit  = ing_commit_done_s4 && (ing_commit_done_bank_s4 == ID);
      assign bank_discard      = ing_discard && (ing_discard_bank == ID);
      assign bank_take         = win_take && (ing_head_q == ID) && (bank_state_q == PK_BANK_READY);
      assign bank_release      = win_release && (bank_state_q == PK_BANK_DETECTING);
      assign bank_int_wr       = ing_wr_s4 && (ing_wr_bank_s4 == ID);

      // ownership
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_state_q <= PK_BANK_FREE;
        end else begin
          case (bank_state_q)
            PK_BANK_FREE: begin
              if (bank_claim_commit && !bank_discard) begin
                bank_state_q <= PK_BANK_INTEGRATING;
              end
            end
            PK_BANK_INTEGRATING: begin
              if (bank_discard) begin
                bank_state_q <= PK_BANK_FREE;
              end else if (bank_done_commit) begin
                bank_state_q <= PK_BANK_READY;
              end
            end
            PK_BANK_READY: begin
              if (bank_take) begin
                bank_state_q <= PK_BANK_DETECTING;
              end
            end
            default: begin
              if (bank_release) begin
                bank_state_q <= PK_BANK_FREE;
              end
            end
          endcase
        end
      end

      // descriptor fields taken at the group start
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_len_q  <= {PK_LEN_W{1'b0}};
          bank_m_q    <= {PK_M_W{1'b0}};
          bank_time_q <= {PK_TIME_W{1'b0}};
          bank_azim_q <= {PK_AZ_W{1'b0}};
          bank_tag_q  <= 1'b0;
        end else if (bank_claim_dec) begin
          bank_len_q  <= ing_len_s0;
          bank_m_q    <= ing_m_s0;
          bank_time_q <= ing_time_s0;
          bank_azim_q <= ing_azim_s0;
          bank_tag_q  <= ing_tag_s0;
        end
      end

      // flags
      assign bank_flag_or =
                ((ing_flag_bank_s0 == ID) ? ing_flag_set_s0 : {PK_FLAGS_W{1'b0}}) |
                ({{(PK_FLAGS_W - 1) {1'b0}}, bank_int_wr && ing_wr_sat_s4} << PK_FLAG_SATURATED);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_flags_q <= {PK_FLAGS_W{1'b0}};
        end else if (bank_claim_dec) begin
          bank_flags_q <= ing_flags_s0;
        end else begin
          bank_flags_q <= bank_flags_q | bank_flag_or;
        end
      end

      // sequence number at completion
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_seq_q <= {PK_SEQ_W{1'b0}};
        end else if (bank_done_commit) begin
          bank_seq_q <= ing_seq_q;
        end
      end

      // Written-length mark. Cells are written in order from 0 in every
      // sweep, so the written cells always form the prefix below it.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_mark_q <= {MARK_W{1'b0}};
        end else if (bank_claim_dec) begin
          bank_mark_q <= {MARK_W{1'b0}};
        end else if (bank_int_wr && ({1'b0, ing_wr_addr_s4} >= bank_mark_q)) begin
          bank_mark_q <= {1'b0, ing_wr_addr_s4} + 1'b1;
        end
      end

      // Port owner. The detector owns a detecting bank, and a ready bank
      // in its take cycle, so a read may come with the take.
      assign bank_det_own = (bank_state_q == PK_BANK_DETECTING) || bank_take;
      assign bank_det_hit = win_rd_en && ({1'b0, win_rd_addr} < bank_mark_q);
      assign bank_int_hit = ing_rd_req_s1 && (ing_rd_bank_s1 == ID) &&
                                  ({1'b0, ing_rd_addr_s1} < bank_mark_q);

      assign ing_det_rd[b] = bank_det_own && bank_det_hit;
      assign ing_int_rd[b] = !bank_det_own && bank_int_hit;

      wire bank_ram_en;
      wire bank_ram_we;
      wire [ADDR_W-1:0] bank_ram_addr;

      assign bank_ram_en = bank_det_own ? bank_det_hit : (bank_int_hit || bank_int_wr);
      assign bank_ram_we = !bank_det_own && bank_int_wr;
      assign bank_ram_addr = bank_det_own ? win_rd_addr :
                                   (bank_int_wr ? ing_wr_addr_s4 : ing_rd_addr_s1);

      pk_ram_sp #(
          .DEPTH(BUF_DEPTH),
          .WIDTH(PK_POW_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_ram_en),
          .we   (bank_ram_we),
          .addr (bank_ram_addr),
          .wdata(ing_wr_data_s4),
          .rdata(ing_ram_rdata[b*PK_POW_W+:PK_POW_W])
      );

      // exports
      assign ing_ready[b] = (bank_state_q == PK_BANK_READY);
      assign ing_bank_state[b*STATE_W+:STATE_W] = bank_state_q;
      assign ing_len_all[b*PK_LEN_W+:PK_LEN_W] = bank_len_q;
      assign ing_m_all[b*PK_M_W+:PK_M_W] = bank_m_q;
      assign ing_time_all[b*PK_TIME_W+:PK_TIME_W] = bank_time_q;
      assign ing_azim_all[b*PK_AZ_W+:PK_AZ_W] = bank_azim_q;
      assign ing_seq_all[b*PK_SEQ_W+:PK_SEQ_W] = bank_seq_q;
      assign ing_flags_all[b*PK_FLAGS_W+:PK_FLAGS_W] = bank_flags_q;
      assign ing_tag_all[b] = bank_tag_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Completion order
  // -------------------------------------------------------------------------
  // The head is the oldest ready bank. A bank completing while the other
  // is ready and not being taken queues behind it.
  wire ing_other_waits;

  assign ing_other_waits = ing_ready[!ing_commit_done_bank_s4] && !win_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_head_q <= 1'b0;
    end else if (ing_commit_done_s4) begin
      if (!ing_other_waits) begin
        ing_head_q <= ing_commit_done_bank_s4;
      end
    end else if (win_take && ing_ready[ing_head_q]) begin
      ing_head_q <= !ing_head_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seq_q <= {PK_SEQ_W{1'b0}};
    end else if (ing_commit_done_s4) begin
      ing_seq_q <= ing_seq_q + 1'b1;
    end
  end

  assign ing_desc_valid = |ing_ready;
  assign ing_desc_bank  = ing_head_q;
  assign ing_desc_len   = ing_len_all[ing_head_q*PK_LEN_W+:PK_LEN_W];
  assign ing_desc_m     = ing_m_all[ing_head_q*PK_M_W+:PK_M_W];
  assign ing_desc_time  = ing_time_all[ing_head_q*PK_TIME_W+:PK_TIME_W];
  assign ing_desc_azim  = ing_azim_all[ing_head_q*PK_AZ_W+:PK_AZ_W];
  assign ing_desc_seq   = ing_seq_all[ing_head_q*PK_SEQ_W+:PK_SEQ_W];
  assign ing_desc_flags = ing_flags_all[ing_head_q*PK_FLAGS_W+:PK_FLAGS_W];
  assign ing_desc_tag   = ing_tag_all[ing_head_q];

  // -------------------------------------------------------------------------
  // Read data
  // -------------------------------------------------------------------------
  // A read at or beyond the mark never reaches the RAM, and its data slot
  // is forced to zero here.
  reg ing_det_valid_s1;
  reg ing_det_bank_s1;
  reg ing_int_valid_s2;
  reg ing_int_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_det_valid_s1 <= 1'b0;
      ing_det_bank_s1  <= 1'b0;
      ing_int_valid_s2 <= 1'b0;
      ing_int_bank_s2  <= 1'b0;
      ing_rd_data      <= {PK_POW_W{1'b0}};
      ing_rd_data_s3   <= {PK_POW_W{1'b0}};
    end else begin
      ing_det_valid_s1 <= |ing_det_rd;
      ing_det_bank_s1 <= ing_det_rd[1];
      ing_int_valid_s2 <= |ing_int_rd;
      ing_int_bank_s2 <= ing_int_rd[1];
      ing_rd_data      <= ing_det_valid_s1 ?
                                ing_ram_rdata[ing_det_bank_s1*PK_POW_W+:PK_POW_W] :
                                {PK_POW_W{1'b0}};
      ing_rd_data_s3   <= ing_int_valid_s2 ?
                                ing_ram_rdata[ing_int_bank_s2*PK_POW_W+:PK_POW_W] :
                                {PK_POW_W{1'b0}};
    end
  end

endmodule
