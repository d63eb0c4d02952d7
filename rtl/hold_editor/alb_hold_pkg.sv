// Hold buffer types shared by the writer, the page pool and the egress
package alb_hold_pkg;

  import alb_ptr_pkg::*;

  // Buffer geometry
  localparam int unsigned LINE_BYTES = 32;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINES = 1024;
  localparam int unsigned LINE_W = 10;
  localparam int unsigned PAGES = 512;
  localparam int unsigned PAGE_W = 9;
  localparam int unsigned PAGE_COUNT_W = PAGE_W + 1;
  localparam int unsigned BEATS_PER_LINE = LINE_BYTES / KEEP_W;

  // A message of MAX_MSG_BYTES holds at most this many pages
  localparam int unsigned MSG_PAGES_W = 5;

  // Write queue sequence numbers, compared modulo their width
  localparam int unsigned WMARK_W = 8;

  // Cycle count for deadlines, compared modulo its width
  localparam int unsigned TIME_W = 10;

  // First beat on exchange out within 28 cycles of the last input beat. The
  // descriptor is queued 5 cycles after that beat, and a beat leaves the
  // scheduler 4 cycles before it reaches the port, so the deadline for the
  // scheduler is the descriptor's cycle plus 19.
  localparam int unsigned FIRST_BYTE_CYCLES = 28;
  localparam int unsigned END_TO_DESC_CYCLES = 5;
  localparam int unsigned SCHED_TO_PORT_CYCLES = 4;
  localparam int unsigned DEADLINE_AFTER_DESC =
      FIRST_BYTE_CYCLES - END_TO_DESC_CYCLES - SCHED_TO_PORT_CYCLES;

  // One stored message, queued at its end
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [PAGE_W-1:0] first_page;
    logic [PAGE_W-1:0] last_page;
    logic [MSG_PAGES_W-1:0] pages;
    logic [MSG_LEN_W-1:0] length;
    edit_marks_t marks;
    logic garbled;
    logic overflow;
    logic [WMARK_W-1:0] wmark;
    logic [TIME_W-1:0] deadline;
  } hold_desc_t;

  // A chain of pages handed back to the free list
  typedef struct packed {
    logic [PAGE_W-1:0] first_page;
    logic [PAGE_W-1:0] last_page;
    logic [MSG_PAGES_W-1:0] pages;
  } page_chain_t;

  // Pages a message of a given stored length occupies
  function automatic logic [MSG_PAGES_W-1:0] pages_of(input logic [MSG_LEN_W-1:0] length);
    return MSG_PAGES_W'(length[MSG_LEN_W-1:6]) + MSG_PAGES_W'(length[5:0] != '0);
  endfunction

  // Beats that a message of a given stored length takes
  function automatic logic [MSG_LEN_W-4:0] beats_of_length(input logic [MSG_LEN_W-1:0] length);
    return (MSG_LEN_W - 3)'(length >> 3) + (MSG_LEN_W - 3)'(length[2:0] != '0);
  endfunction

  // Keep mask of a beat with this many message bytes left
  function automatic logic [KEEP_W-1:0] keep_of(input logic [MSG_LEN_W-1:0] remaining);
    if (remaining >= MSG_LEN_W'(KEEP_W)) return '1;
    return KEEP_W'((1 << remaining[2:0]) - 1);
  endfunction

  // Bit mask of the bytes set in a keep mask
  function automatic logic [DATA_W-1:0] byte_mask(input logic [KEEP_W-1:0] keep);
    for (int i = 0; i < KEEP_W; i++) begin
      byte_mask[8*i+:8] = {8{keep[i]}};
    end
  endfunction

  // Every beat that the editor adds to a segment, where 9 or 34 gains
  // digits, holds the scheduler for a cycle when the segment ends. A 34 of
  // one digit can gain nine and 9 one more, which is two beats, and a 34 of
  // two digits only when 9 gains one too.
  localparam int unsigned GROW_W = 3;

  function automatic logic [GROW_W-1:0] grown_beats(input edit_marks_t marks);
    logic body_carry;
    case (marks.body_length_len)
      FIELD_LEN_W'(1): body_carry = (marks.body_length + MSG_LEN_W'(8) >= MSG_LEN_W'(10));
      FIELD_LEN_W'(2): body_carry = (marks.body_length + MSG_LEN_W'(8) >= MSG_LEN_W'(100));
      FIELD_LEN_W'(3): body_carry = (marks.body_length + MSG_LEN_W'(8) >= MSG_LEN_W'(1000));
      default:         body_carry = 1'b0;
    endcase
    if ((marks.seq_len <= FIELD_LEN_W'(1))
        || ((marks.seq_len == FIELD_LEN_W'(2)) && body_carry)) begin
      return GROW_W'(2);
    end
    return GROW_W'(1);
  endfunction

endpackage
