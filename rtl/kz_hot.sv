// Hot tier: four banks of 256-byte pages, the page link table, the free list and the reservation count.
module kz_hot
  import kz_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             resv_valid_i,
    input  logic         [FRAME_PAGES_W-1:0] resv_pages_i,
    output logic         [ PAGE_COUNT_W-1:0] avail_pages_o,
    input  logic                             release_valid_i,
    input  logic         [FRAME_PAGES_W-1:0] release_pages_i,
    output logic         [ PAGE_COUNT_W-1:0] used_pages_o,
    output logic         [ PAGE_COUNT_W-1:0] resv_pages_o,
    input  logic                             alloc_valid_i,
    input  logic                             alloc_has_prev_i,
    input  logic         [       PAGE_W-1:0] alloc_prev_i,
    output logic                             alloc_ready_o,
    output logic         [       PAGE_W-1:0] alloc_page_o,
    input  logic                             wr_valid_i,
    input  kz_hot_wr_t                       wr_i,
    input  logic                             decomp_rd_valid_i,
    input  kz_hot_rd_t                       decomp_rd_i,
    output logic                             decomp_rd_ready_o,
    output logic                             decomp_rdata_valid_o,
    output logic         [       WORD_W-1:0] decomp_rdata_o,
    input  logic         [       PAGE_W-1:0] decomp_link_page_i,
    output logic         [       PAGE_W-1:0] decomp_link_next_o,
    input  logic                             migrate_rd_valid_i,
    input  kz_hot_rd_t                       migrate_rd_i,
    output logic                             migrate_rd_ready_o,
    output logic                             migrate_rdata_valid_o,
    output logic         [       WORD_W-1:0] migrate_rdata_o,
    input  logic         [       PAGE_W-1:0] migrate_link_page_i,
    output logic         [       PAGE_W-1:0] migrate_link_next_o,
    input  logic                             free_valid_i,
    input  kz_hot_free_t                     free_i,
    output logic                             free_ready_o,

    output logic power_idle_o
);

  localparam int unsigned BANK_W = $clog2(HOT_BANKS);
  localparam int unsigned ROW_W = PAGE_W - BANK_W + PAGE_WORD_W;
  localparam int unsigned BANK_ROWS = 1 << ROW_W;
  localparam logic [PAGE_COUNT_W-1:0] ALL_PAGES = PAGE_COUNT_W'(PAGES);

  // ==========================================================================
  // FREE LIST
  // ==========================================================================
  // The link table is control state. Its reset value chains every page to the
  // next one, so the free list holds pages 0 to 255 in order without an init
  // sweep.
  logic [       PAGES-1:0][PAGE_W-1:0] link_q;
  logic [      PAGE_W-1:0]             head_q;
  logic [      PAGE_W-1:0]             tail_q;
  logic [PAGE_COUNT_W-1:0]             free_count_q;

  logic                                alloc_fire;
  logic                                free_fire;
  logic                                last_free;
  logic                                list_restart;
  logic                                head_en;
  logic [      PAGE_W-1:0]             head_d;
  logic                                count_en;
  logic [PAGE_COUNT_W-1:0]             count_freed;
  logic [PAGE_COUNT_W-1:0]             count_freed_less;
  logic [PAGE_COUNT_W-1:0]             count_less;
  logic [PAGE_COUNT_W-1:0]             free_count_d;

  assign alloc_ready_o = free_count_q != '0;
  assign alloc_page_o = head_q;
  assign free_ready_o = 1'b1;

  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign free_fire = free_valid_i && free_ready_o;
  assign last_free = free_count_q == PAGE_COUNT_W'(1);

  // A chain freed into an empty list, or while its last page is taken, starts
  // the list afresh. The splice still links the stale tail, which is the last
  // page of some frame, so its link is not read.
  assign list_restart = free_fire && ((free_count_q == '0) || (alloc_fire && last_free));

  assign head_en = alloc_fire || list_restart;
  assign head_d = list_restart ? free_i.first_page : link_q[head_q];

  // The allocation and the free both settle late in the cycle, the free
  // behind the table's grant, so every sum is formed from registers ahead of
  // them and they only pick one. The pick is an AND-OR and not a
  // multiplexer, because synthesis turns a multiplexer between a sum and the
  // sum less one into a subtraction with the allocation as its carry in.
  assign count_en = alloc_fire || free_fire;
  assign count_freed = free_count_q + PAGE_COUNT_W'(free_i.pages);
  assign count_freed_less = count_freed - PAGE_COUNT_W'(1);
  assign count_less = free_count_q - PAGE_COUNT_W'(1);
  assign free_count_d = ({PAGE_COUNT_W{free_fire && alloc_fire}} & count_freed_less)
                      | ({PAGE_COUNT_W{free_fire && !alloc_fire}} & count_freed)
                      | ({PAGE_COUNT_W{!free_fire && alloc_fire}} & count_less);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (head_en) begin
      head_q <= head_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= PAGE_W'(PAGES - 1);
    end else if (free_fire) begin
      tail_q <= free_i.last_page;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= ALL_PAGES;
    end else if (count_en) begin
      free_count_q <= free_count_d;
    end
  end

  // ==========================================================================
  // LINK TABLE
  // ==========================================================================
  // An allocation links its page behind the previous page of the frame one
  // cycle later, from registers, because the allocation comes late from the
  // frame builder's packer and the link write decodes all 256 entries. A
  // splice links the freed chain behind the tail at once. The two never write
  // one entry in a cycle: the previous page is in use, while the tail is
  // free, is the page taken in the cycle before, or is stale in an empty list.
  logic              chain_valid_q;
  logic [PAGE_W-1:0] chain_page_q;
  logic [PAGE_W-1:0] chain_next_q;
  logic              chain_take;

  assign chain_take = alloc_fire && alloc_has_prev_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= 1'b0;
    end else if (chain_take || chain_valid_q) begin
      chain_valid_q <= chain_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_page_q <= '0;
      chain_next_q <= '0;
    end else if (chain_take) begin
      chain_page_q <= alloc_prev_i;
      chain_next_q <= head_q;
    end
  end

  for (genvar page = 0; page < PAGES; page++) begin : g_link
    logic chain_en;
    logic splice_en;

    assign chain_en  = chain_valid_q && (chain_page_q == PAGE_W'(page));
    assign splice_en = free_fire && (tail_q == PAGE_W'(page));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[page] <= PAGE_W'(page + 1);
      end else if (chain_en || splice_en) begin
        link_q[page] <= chain_en ? chain_next_q : free_i.first_page;
      end
    end
  end

  // The link owed to the last allocation is passed on to the readers, so
  // they see it in the cycle after the allocation as before.
  assign decomp_link_next_o = (chain_valid_q && (chain_page_q == decomp_link_page_i)) ? chain_next_q
                            : link_q[decomp_link_page_i];
  assign migrate_link_next_o = (chain_valid_q && (chain_page_q == migrate_link_page_i)) ? chain_next_q
                             : link_q[migrate_link_page_i];

  // ==========================================================================
  // RESERVATIONS
  // ==========================================================================
  logic [PAGE_COUNT_W-1:0] resv_q;
  logic                    resv_en;
  logic [PAGE_COUNT_W-1:0] resv_moved;
  logic [PAGE_COUNT_W-1:0] resv_moved_less;
  logic [PAGE_COUNT_W-1:0] resv_d;

  // Late allocation request picks between two sums, through an AND-OR for
  // the same reason as the free count
  assign resv_en = resv_valid_i || release_valid_i || alloc_fire;
  assign resv_moved = resv_q + (resv_valid_i ? PAGE_COUNT_W'(resv_pages_i) : '0)
                    - (release_valid_i ? PAGE_COUNT_W'(release_pages_i) : '0);
  assign resv_moved_less = resv_moved - PAGE_COUNT_W'(1);
  assign resv_d = ({PAGE_COUNT_W{alloc_fire}} & resv_moved_less)
                | ({PAGE_COUNT_W{!alloc_fire}} & resv_moved);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else if (resv_en) begin
      resv_q <= resv_d;
    end
  end

  assign avail_pages_o = free_count_q - resv_q;
  assign used_pages_o  = ALL_PAGES - free_count_q;
  assign resv_pages_o  = resv_q;

  // ==========================================================================
  // BANK ARBITRATION
  // ==========================================================================
  // The frame builder writes in the cycle it asks. A read is granted when its
  // bank is free of that write, and the migration read also yields to the
  // decompressor.
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] decomp_bank;
  logic [BANK_W-1:0] migrate_bank;
  logic [ ROW_W-1:0] wr_row;
  logic [ ROW_W-1:0] decomp_row;
  logic [ ROW_W-1:0] migrate_row;
  logic              decomp_grant;
  logic              migrate_grant;
  logic [WORD_W-1:0] wr_bit_mask;

  assign wr_bank = wr_i.page[BANK_W-1:0];
  assign decomp_bank = decomp_rd_i.page[BANK_W-1:0];
  assign migrate_bank = migrate_rd_i.page[BANK_W-1:0];
  assign wr_row = {wr_i.page[PAGE_W-1:BANK_W], wr_i.word};
  assign decomp_row = {decomp_rd_i.page[PAGE_W-1:BANK_W], decomp_rd_i.word};
  assign migrate_row = {migrate_rd_i.page[PAGE_W-1:BANK_W], migrate_rd_i.word};

  assign decomp_rd_ready_o = !(wr_valid_i && (wr_bank == decomp_bank));
  assign migrate_rd_ready_o = !(wr_valid_i && (wr_bank == migrate_bank))
                           && !(decomp_rd_valid_i && (decomp_bank == migrate_bank));

  assign decomp_grant = decomp_rd_valid_i && decomp_rd_ready_o;
  assign migrate_grant = migrate_rd_valid_i && migrate_rd_ready_o;

  for (genvar lane = 0; lane < WORD_BYTES; lane++) begin : g_mask
    assign wr_bit_mask[8*lane+:8] = {8{wr_i.mask[lane]}};
  end

  // ==========================================================================
  // BANKS
  // ==========================================================================
  logic [HOT_BANKS-1:0]             bank_cs;
  logic [HOT_BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < HOT_BANKS; bank++) begin : g_bank
    logic             wr_hit;
    logic             decomp_hit;
    logic             migrate_hit;
    logic [ROW_W-1:0] row;

    assign wr_hit        = wr_valid_i && (wr_bank == BANK_W'(bank));
    assign decomp_hit    = decomp_grant && (decomp_bank == BANK_W'(bank));
    assign migrate_hit   = migrate_grant && (migrate_bank == BANK_W'(bank));
    assign bank_cs[bank] = wr_hit || decomp_hit || migrate_hit;

    always_comb begin
      if (wr_hit) begin
        row = wr_row;
      end else if (decomp_hit) begin
        row = decomp_row;
      end else begin
        row = migrate_row;
      end
    end

    kz_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .cs_i   (bank_cs[bank]),
        .we_i   (wr_hit),
        .addr_i (row),
        .wdata_i(wr_i.data),
        .wmask_i(wr_bit_mask),
        .rdata_o(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // READ RETURN
  // ==========================================================================
  logic              decomp_valid_q;
  logic              migrate_valid_q;
  logic [BANK_W-1:0] decomp_bank_q;
  logic [BANK_W-1:0] migrate_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decomp_valid_q <= 1'b0;
    end else if (decomp_grant || decomp_valid_q) begin
      decomp_valid_q <= decomp_grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      migrate_valid_q <= 1'b0;
    end else if (migrate_grant || migrate_valid_q) begin
      migrate_valid_q <= migrate_grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decomp_bank_q <= '0;
    end else if (decomp_grant) begin
      decomp_bank_q <= decomp_bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      migrate_bank_q <= '0;
    end else if (migrate_grant) begin
      migrate_bank_q <= migrate_bank;
    end
  end

  assign decomp_rdata_valid_o  = decomp_valid_q;
  assign decomp_rdata_o        = bank_rdata[decomp_bank_q];
  assign migrate_rdata_valid_o = migrate_valid_q;
  assign migrate_rdata_o       = bank_rdata[migrate_bank_q];

  assign power_idle_o          = !decomp_valid_q && !migrate_valid_q && !chain_valid_q;

endmodule
