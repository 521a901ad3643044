// Types of the frame builder shared by its packer and its context store.
package kz_frame_build_pkg;

  import kz_pkg::*;

  // Sizes here serve the packer, the context store and the checker, so no one module uses them all.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BYTE_W = $clog2(WORD_BYTES);
  localparam int unsigned POS_W = FRAME_PAGES_W + $clog2(PAGE_BYTES);  // byte position in the frame
  localparam int unsigned WPOS_W = POS_W - BYTE_W;  // word position in the frame
  localparam int unsigned GROUP_TOKENS = 8;
  localparam int unsigned GROUP_BYTES_MAX = 1 + 2 * GROUP_TOKENS;

  // Bytes from the first unwritten word on. A word leaves at every beat that
  // finishes eight bytes, and then at most 22 bytes stay after a beat of one
  // or two tokens, as after a beat of one. The working copy needs five more
  // for two matches and the flag byte of the group they open.
  localparam int unsigned BUF_BYTES = 22;
  localparam int unsigned WORK_BYTES = BUF_BYTES + 5;
  localparam int unsigned FILL_W = 5;
  /* verilator lint_on UNUSEDPARAM */

  // A lane of a DATA beat without its record marks
  typedef struct packed {
    logic [7:0]        data;
    logic              is_match;
    logic [DIST_W-1:0] dist_m1;
    logic [LEN_W-1:0]  len_m3;
  } kz_fb_token_t;

  // Stream context, held in a register set while the stream is active and in
  // the context RAMs otherwise
  typedef struct packed {
    logic                      lzss;        // LZSS or TS+LZSS frame
    logic [2:0]                tokens;      // tokens of the open group
    logic [6:0]                flags;       // flag bits of the open group
    logic [FILL_W-1:0]         ready;       // buffer bytes in final order, group start
    logic [FILL_W-1:0]         fill;        // buffer bytes in all
    logic [BUF_BYTES-1:0][7:0] bytes;
    logic [31:0]               crc;         // written words, in the RAMs only
    logic [WPOS_W-1:0]         wpos;        // word of buffer byte 0
    logic [PAGE_W-1:0]         cur_page;
    logic [PAGE_W-1:0]         first_page;
  } kz_fb_ctx_t;

  localparam int unsigned CTX_W = $bits(kz_fb_ctx_t);

endpackage
