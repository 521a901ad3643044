// Chunk free list, chunk links and descriptor queue of the record buffer.
module kz_ingest_buf
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cfg_ovf_drop_i,

    input  logic              rx_buf_alloc_valid_i,
    output logic              buf_rx_alloc_ready_o,
    output kz_chunk_t         buf_rx_alloc_chunk_o,
    input  logic              rx_buf_link_valid_i,
    input  kz_chunk_t         rx_buf_link_prev_i,
    input  kz_chunk_t         rx_buf_link_read_i,
    output kz_chunk_t         buf_rx_link_next_o,
    input  kz_ingest_splice_t rx_buf_splice_i,
    input  logic              rx_buf_room_i,
    input  logic              rx_buf_desc_valid_i,
    input  kz_ingest_desc_t   rx_buf_desc_i,

    output logic            buf_class_head_valid_o,
    output kz_ingest_desc_t buf_class_head_o,
    output logic            buf_class_next_valid_o,
    output kz_ingest_desc_t buf_class_next_o,
    input  logic            class_buf_pop_i,
    input  logic            class_buf_drop_i,
    input  logic            class_buf_lock_i,
    output logic            buf_class_overflow_o,

    input  kz_chunk_t         out_buf_link_read_i,
    output kz_chunk_t         buf_out_link_next_o,
    input  kz_ingest_splice_t out_buf_splice_i,

    output logic [CHUNK_COUNT_W-1:0] buf_free_count_o,
    output logic [$clog2(DESC_DEPTH+1)-1:0] buf_desc_count_o
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned DROP_SOURCE = 0;
  localparam int unsigned RX_SOURCE = 1;
  localparam int unsigned OUT_SOURCE = 2;
  localparam logic [CHUNK_COUNT_W-1:0] ALL_FREE = CHUNK_COUNT_W'(CHUNKS);

  // ==========================================================================
  // DESCRIPTOR QUEUE
  // ==========================================================================
  logic              head_pop;
  logic              overflow_drop;
  kz_ingest_splice_t splice_d      [SOURCES];
  kz_ingest_splice_t splice_q      [SOURCES];
  logic              returning;

  // Drop oldest frees the head record only for a beat that waits for room,
  // and never while the classifier holds the head. The lock covers every
  // cycle in which the classifier pops or drops the head, so the pop, which
  // settles late, is left out. While a chain is on its way back to the free
  // list the beat waits for it instead.
  assign overflow_drop = rx_buf_room_i && cfg_ovf_drop_i && buf_class_head_valid_o
                       && !class_buf_lock_i && !returning;
  assign head_pop = class_buf_pop_i || class_buf_drop_i || overflow_drop;

  // The oldest record sits in a register in front of the queue, so that the
  // classifier can start on the record behind it while the oldest one is
  // dispatched. A new record goes straight into the register only when both
  // are empty at the start of the cycle, because a push that waited for the
  // classifier's pop would put its late decision into the queue's write
  // enables.
  logic                                     head_valid_q;
  kz_ingest_desc_t                          head_q;
  logic                                     head_load;
  logic                                     bypass;
  logic                                     head_fill;
  logic                                     rest_in_valid;
  logic                                     rest_in_ready;
  logic                                     rest_valid;
  logic                                     rest_pop;
  kz_ingest_desc_t                          rest;
  logic            [$clog2(DESC_DEPTH)-1:0] rest_count;

  assign bypass        = !head_valid_q && !rest_valid;
  assign head_load     = !head_valid_q || head_pop;
  assign head_fill     = rest_valid || (bypass && rx_buf_desc_valid_i);
  assign rest_pop      = head_load && rest_valid;
  assign rest_in_valid = rx_buf_desc_valid_i && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load && (head_valid_q || head_fill)) begin
      head_valid_q <= head_fill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (head_load && head_fill) begin
      head_q <= rest_valid ? rest : rx_buf_desc_i;
    end
  end

  kz_fifo #(
      .WIDTH($bits(kz_ingest_desc_t)),
      .DEPTH(DESC_DEPTH - 1)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rest_in_valid),
      .in_ready_o (rest_in_ready),
      .in_data_i  (rx_buf_desc_i),
      .out_valid_o(rest_valid),
      .out_ready_i(rest_pop),
      .out_data_o (rest),
      .count_o    (rest_count)
  );

  assign buf_class_head_valid_o = head_valid_q;
  assign buf_class_head_o = head_q;
  assign buf_class_next_valid_o = rest_valid;
  assign buf_class_next_o = rest;
  assign buf_desc_count_o = ($clog2(
      DESC_DEPTH + 1
  ))'(rest_count) + ($clog2(
      DESC_DEPTH + 1
  ))'(head_valid_q);

  assign buf_class_overflow_o = overflow_drop;

  // ==========================================================================
  // RETURNED CHAINS
  // ==========================================================================
  // Chains given back by the receiver, the beat path and a head drop join the
  // free list in the next cycle, from flops, because their valids settle too
  // late for the link table.
  always_comb begin
    splice_d[DROP_SOURCE]       = '0;
    splice_d[DROP_SOURCE].valid = class_buf_drop_i || overflow_drop;
    splice_d[DROP_SOURCE].first = buf_class_head_o.first;
    splice_d[DROP_SOURCE].last  = buf_class_head_o.last;
    splice_d[DROP_SOURCE].count = REC_CHUNKS_W'(((buf_class_head_o.len - 1'b1) >> 5) + 1'b1);
    splice_d[RX_SOURCE]         = rx_buf_splice_i;
    splice_d[OUT_SOURCE]        = out_buf_splice_i;
  end

  for (genvar k = 0; k < SOURCES; k++) begin : g_return
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        splice_q[k] <= '0;
      end else if (splice_d[k].valid || splice_q[k].valid) begin
        splice_q[k] <= splice_d[k];
      end
    end
  end

  assign returning = splice_q[DROP_SOURCE].valid || splice_q[RX_SOURCE].valid
                   || splice_q[OUT_SOURCE].valid;

  // ==========================================================================
  // CHUNK LINKS AND FREE LIST
  // ==========================================================================
  kz_chunk_t                     link_q       [ CHUNKS];
  kz_chunk_t                     free_head_q;
  kz_chunk_t                     free_head_d;
  kz_chunk_t                     free_tail_q;
  kz_chunk_t                     free_tail_d;
  logic      [CHUNK_COUNT_W-1:0] free_count_q;
  logic      [CHUNK_COUNT_W-1:0] free_count_d;
  logic                          free_en;

  logic      [      SOURCES-1:0] chain_write;
  kz_chunk_t                     chain_next   [SOURCES];
  logic                          chains_valid;
  logic                          tail_write;
  kz_chunk_t                     tail_next;

  assign buf_rx_alloc_ready_o = free_count_q != '0;
  assign buf_rx_alloc_chunk_o = free_head_q;
  assign buf_rx_link_next_o   = link_q[rx_buf_link_read_i];
  assign buf_out_link_next_o  = link_q[out_buf_link_read_i];
  assign buf_free_count_o     = free_count_q;

  // Up to three chains join the tail in one cycle, each one linked behind the
  // one before it. A link is written in the chunk that gets the successor:
  // the list tail, or the last chunk of a chain that another one follows.
  always_comb begin
    chains_valid = 1'b0;
    tail_next    = '0;
    for (int k = SOURCES - 1; k >= 0; k--) begin
      chain_write[k] = splice_q[k].valid && chains_valid;
      chain_next[k]  = tail_next;
      if (splice_q[k].valid) begin
        chains_valid = 1'b1;
        tail_next    = splice_q[k].first;
      end
    end
  end

  // The tail link is written whenever the list holds a chunk, also when the
  // receiver takes that last chunk in the same cycle, so that the link table
  // does not wait for the receiver. The receiver then owns the chunk and
  // writes its link before the link is read.
  always_comb begin
    tail_write  = chains_valid && (free_count_q != '0);
    free_head_d = rx_buf_alloc_valid_i ? link_q[free_head_q] : free_head_q;
    if (chains_valid && (free_count_q == CHUNK_COUNT_W'(rx_buf_alloc_valid_i))) begin
      free_head_d = tail_next;
    end
    free_tail_d = free_tail_q;
    for (int unsigned k = 0; k < SOURCES; k++) begin
      if (splice_q[k].valid) begin
        free_tail_d = splice_q[k].last;
      end
    end
  end

  // The allocation is counted last, because it settles latest
  always_comb begin
    free_count_d = free_count_q;
    for (int unsigned k = 0; k < SOURCES; k++) begin
      if (splice_q[k].valid) begin
        free_count_d = free_count_d + CHUNK_COUNT_W'(splice_q[k].count);
      end
    end
    free_count_d = free_count_d - CHUNK_COUNT_W'(rx_buf_alloc_valid_i);
  end

  assign free_en = rx_buf_alloc_valid_i || splice_q[0].valid || splice_q[1].valid || splice_q[2].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_head_q  <= '0;
      free_tail_q  <= kz_chunk_t'(CHUNKS - 1);
      free_count_q <= ALL_FREE;
    end else if (free_en) begin
      free_head_q  <= free_head_d;
      free_tail_q  <= free_tail_d;
      free_count_q <= free_count_d;
    end
  end

  // Link table, reset to the chain 0, 1, ..., 63
  for (genvar i = 0; i < CHUNKS; i++) begin : g_link
    logic      link_en;
    kz_chunk_t link_d;

    always_comb begin
      link_en = 1'b0;
      link_d  = link_q[i];
      if (rx_buf_link_valid_i && (rx_buf_link_prev_i == kz_chunk_t'(i))) begin
        link_en = 1'b1;
        link_d  = buf_rx_alloc_chunk_o;
      end
      if (tail_write && (free_tail_q == kz_chunk_t'(i))) begin
        link_en = 1'b1;
        link_d  = tail_next;
      end
      for (int unsigned k = 0; k < SOURCES; k++) begin
        if (chain_write[k] && (splice_q[k].last == kz_chunk_t'(i))) begin
          link_en = 1'b1;
          link_d  = chain_next[k];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[i] <= kz_chunk_t'((i + 1) % CHUNKS);
      end else if (link_en) begin
        link_q[i] <= link_d;
      end
    end
  end

  // ==========================================================================
  // UNUSED
  // ==========================================================================
  // The queue cannot fill: every record in it holds at least one of the 64
  // chunks. The checker asserts it.
  logic unused_desc_ready;
  assign unused_desc_ready = rest_in_ready;

endmodule
