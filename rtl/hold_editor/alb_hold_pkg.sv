// Hold buffer types shared by the writer, the page pool and the egress
package alb_hold_pkg;

  import alb_ptr_pkg::*;
  import alb_editor_pkg::*;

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
  localparam int unsigned TIME_W = 13;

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

  // Bytes that a beat gains when the editor rewrites 9 and 34: the new
  // digits at the beat of the first old digit, less the old digits in the
  // beat. The old value can spill into a following beat or line. The digits
  // of 10 go back in place, so 10 moves no byte.
  localparam int unsigned GROW_W = 6;
  localparam int unsigned DIGITS_W = 4;
  localparam int unsigned ADDED_W = 3;
  localparam int unsigned LINE_INDEX_W = MSG_LEN_W - $clog2(LINE_BYTES);

  typedef logic [GROW_W-1:0] grow_t;
  typedef grow_t [BEATS_PER_LINE-1:0] line_grow_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [DIGITS_W-1:0] old_len;
    logic [DIGITS_W-1:0] new_len;
  } field_edit_t;

  typedef struct packed {
    logic renumber;
    field_edit_t body;
    field_edit_t seq;
  } edit_fields_t;

  function automatic logic [DIGITS_W-1:0] decimal_digits(input logic [MSG_LEN_W:0] value);
    if (value >= (MSG_LEN_W + 1)'(1000)) return DIGITS_W'(4);
    if (value >= (MSG_LEN_W + 1)'(100)) return DIGITS_W'(3);
    if (value >= (MSG_LEN_W + 1)'(10)) return DIGITS_W'(2);
    return DIGITS_W'(1);
  endfunction

  // 9 takes the old body length plus the change of 34, as the editor writes
  // it. Without renumbering the editor leaves every byte in place.
  function automatic edit_fields_t edit_fields(input edit_marks_t marks, input logic renumber,
                                               input logic [SEQ_LEN_W-1:0] seq_digits);
    edit_fields_t fields;
    logic [MSG_LEN_W:0] body;
    fields.body.offset = marks.body_length_offset;
    fields.body.old_len = DIGITS_W'(marks.body_length_len);
    fields.seq.offset = marks.seq_offset;
    fields.seq.old_len = DIGITS_W'(marks.seq_len);
    body = (MSG_LEN_W + 1)'(marks.body_length) + (MSG_LEN_W + 1)'(seq_digits)
        - (MSG_LEN_W + 1)'(marks.seq_len);
    fields.body.new_len = renumber ? decimal_digits(body) : fields.body.old_len;
    fields.seq.new_len = renumber ? DIGITS_W'(seq_digits) : fields.seq.old_len;
    fields.renumber = renumber;
    return fields;
  endfunction

  function automatic grow_t field_grow(input field_edit_t field, input logic [OFFSET_W-4:0] beat);
    logic [OFFSET_W:0] first;
    logic [OFFSET_W:0] last;
    logic [OFFSET_W:0] beat_first;
    logic [OFFSET_W:0] beat_last;
    logic [GROW_W-1:0] overlap;
    grow_t grow;
    first = (OFFSET_W + 1)'(field.offset);
    last = first + (OFFSET_W + 1)'(field.old_len);
    beat_first = {1'b0, beat, 3'b000};
    beat_last = beat_first + (OFFSET_W + 1)'(KEEP_W);
    if (last > beat_last) last = beat_last;
    if (first < beat_first) first = beat_first;
    overlap = (last > first) ? GROW_W'(last - first) : '0;
    grow = -overlap;
    if (field.offset[OFFSET_W-1:3] == beat) grow = grow + GROW_W'(field.new_len);
    return grow;
  endfunction

  function automatic line_grow_t line_grow(input edit_fields_t fields,
                                           input logic [LINE_INDEX_W-1:0] line);
    line_grow_t grow;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      grow[beat] = field_grow(fields.body, (OFFSET_W - 3)'({line, 2'(beat)})) +
          field_grow(fields.seq, (OFFSET_W - 3)'({line, 2'(beat)}));
      if (!fields.renumber) grow[beat] = '0;
    end
    return grow;
  endfunction

  // Beats that the editor adds to a segment that gained the given bytes and
  // whose last beat holds last_bytes stored bytes. A segment that shrinks
  // adds none.
  function automatic logic [ADDED_W-1:0] added_beats(input grow_t grow,
                                                     input logic [KEEP_W/2:0] last_bytes);
    logic [GROW_W:0] total;
    logic [ADDED_W-1:0] beats;
    beats = '0;
    if (!grow[GROW_W-1]) begin
      total = (GROW_W + 1)'(grow) + (GROW_W + 1)'(last_bytes);
      for (int extra = 1; extra < 2 ** ADDED_W; extra++) begin
        if (total > (GROW_W + 1)'(KEEP_W * extra)) beats = ADDED_W'(extra);
      end
    end
    return beats;
  endfunction

endpackage
