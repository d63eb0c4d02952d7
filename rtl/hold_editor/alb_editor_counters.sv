// Next outbound 34 of every session, kept in BCD, and its host commands.
// The editor reads a session's counter combinationally on the first beat of a
// renumbered message and advances it in BCD the same cycle, so no message
// needs a binary-to-decimal conversion. Host writes and reads convert
// sequentially (32 double-dabble steps, or 10 multiply-by-ten steps).
module alb_editor_counters
  import alb_ptr_pkg::*;
  import alb_editor_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter bit OUTPUT = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [SESSION_W-1:0] i_read_session,
    output logic      [SEQ_BCD_W-1:0] o_read_value,
    input  logic                      i_advance,
    input  logic                      i_cmd_valid,
    input  host_cmd_t                 i_cmd,
    output logic                      o_rsp_valid,
    output host_rsp_t                 o_rsp,
    output logic      [SEQ_LEN_W-1:0] o_digits      [SESSIONS]
);

  localparam int unsigned SESSION_INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned STEP_W = $clog2(SEQ_W + 1);
  localparam logic [SEQ_BCD_W-1:0] BCD_ONE = SEQ_BCD_W'(1);
  localparam logic [SEQ_BCD_W-1:0] BCD_SEQ_MAX = 40'h42_9496_7295;

  typedef enum logic [1:0] {
    ST_IDLE      = 2'd0,
    ST_TO_BCD    = 2'd1,
    ST_TO_BINARY = 2'd2,
    ST_ANSWER    = 2'd3
  } state_e;

  logic [SEQ_BCD_W-1:0] counter_r[SESSIONS];
  logic [SEQ_BCD_W-1:0] advanced;
  logic advance_r;
  logic [SESSION_INDEX_W-1:0] advance_index_r;
  logic [SEQ_BCD_W-1:0] advance_value_r;
  logic advance_write;

  state_e state_r;
  logic [STEP_W-1:0] steps_r;
  logic [SESSION_INDEX_W-1:0] session_r;
  logic [SESSION_INDEX_W-1:0] read_index;
  logic [SESSION_INDEX_W-1:0] cmd_index;
  logic [SEQ_BCD_W-1:0] bcd_r;
  logic [SEQ_W-1:0] binary_r;
  logic refused_r;
  logic is_write_r;
  logic cmd_ours;
  logic cmd_in_range;
  logic host_write;

  // Read and BCD increment
  assign read_index = i_read_session[SESSION_INDEX_W-1:0];
  assign cmd_index = i_cmd.index[SESSION_INDEX_W-1:0];
  assign o_read_value = counter_r[read_index];

  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int digit = 0; digit < SEQ_DIGITS; digit++) begin
      if (carry && (advance_value_r[digit*BCD_W+:BCD_W] == BCD_W'(9))) begin
        advanced[digit*BCD_W+:BCD_W] = '0;
      end else begin
        advanced[digit*BCD_W+:BCD_W] = advance_value_r[digit*BCD_W+:BCD_W] + BCD_W'(carry);
        carry = 1'b0;
      end
    end
    // The counter is 32 bits wide, so it wraps to 0 after 4294967295
    if (advance_value_r == BCD_SEQ_MAX) begin
      advanced = '0;
    end
  end

  // Command decode
  assign cmd_ours = i_cmd_valid && (state_r == ST_IDLE) && (i_cmd.data[0] == OUTPUT) &&
      ((i_cmd.op == CMD_OUT_SEQ_WRITE) || (i_cmd.op == CMD_OUT_SEQ_READ));
  assign cmd_in_range = (i_cmd.index < CMD_INDEX_W'(SESSIONS));
  assign host_write = (state_r == ST_TO_BCD) && (steps_r == '0);

  // Conversion sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      steps_r <= '0;
      session_r <= '0;
      bcd_r <= '0;
      binary_r <= '0;
      refused_r <= 1'b0;
      is_write_r <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (cmd_ours) begin
            session_r <= cmd_index;
            is_write_r <= (i_cmd.op == CMD_OUT_SEQ_WRITE);
            refused_r <= !cmd_in_range;
            bcd_r <= '0;
            binary_r <= i_cmd.data[32+:SEQ_W];
            steps_r <= STEP_W'(SEQ_W);
            if (!cmd_in_range) begin
              state_r <= ST_ANSWER;
            end else if (i_cmd.op == CMD_OUT_SEQ_WRITE) begin
              state_r <= ST_TO_BCD;
            end else begin
              bcd_r <= counter_r[cmd_index];
              binary_r <= '0;
              steps_r <= STEP_W'(SEQ_DIGITS);
              state_r <= ST_TO_BINARY;
            end
          end
        end

        ST_TO_BCD: begin
          if (steps_r == '0) begin
            state_r <= ST_ANSWER;
          end else begin
            bcd_r <= dabble_step(bcd_r, binary_r[SEQ_W-1]);
            binary_r <= {binary_r[SEQ_W-2:0], 1'b0};
            steps_r <= steps_r - 1'b1;
          end
        end

        ST_TO_BINARY: begin
          if (steps_r == '0) begin
            state_r <= ST_ANSWER;
          end else begin
            binary_r <= (binary_r << 3) + (binary_r << 1) + SEQ_W'(bcd_r[SEQ_BCD_W-1-:BCD_W]);
            bcd_r <= {bcd_r[SEQ_BCD_W-BCD_W-1:0], BCD_W'(0)};
            steps_r <= steps_r - 1'b1;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // The counter moves on a cycle after it is read, which keeps the increment
  // off the input beat's path. A session's next message starts at least four
  // beats later, so no read sees the old value. A host write in either cycle
  // wins over the advance, because that message started before the write was
  // answered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r <= 1'b0;
    end else begin
      advance_r <= i_advance && !(host_write && (session_r == read_index));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      advance_index_r <= read_index;
      advance_value_r <= o_read_value;
    end
  end

  assign advance_write = advance_r && !(host_write && (session_r == advance_index_r));

  // Counter store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int session = 0; session < SESSIONS; session++) begin
        counter_r[session] <= BCD_ONE;
      end
    end else begin
      if (advance_write) begin
        counter_r[advance_index_r] <= advanced;
      end
      if (host_write) begin
        counter_r[session_r] <= bcd_r;
      end
    end
  end

  // Digits of every counter, for the scheduler's count of added beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int session = 0; session < SESSIONS; session++) begin
        o_digits[session] <= SEQ_LEN_W'(1);
      end
    end else begin
      for (int session = 0; session < SESSIONS; session++) begin
        o_digits[session] <= seq_digit_count(counter_r[session]);
      end
    end
  end

  // Answer
  always_comb begin
    o_rsp_valid = (state_r == ST_ANSWER);
    o_rsp = '0;
    o_rsp.status = refused_r ? CST_REFUSED : CST_OK;
    if (!refused_r && !is_write_r) begin
      o_rsp.data[32+:SEQ_W] = binary_r;
    end
  end

`ifndef SYNTHESIS
  // Commands arrive one at a time
  a_no_command_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && (state_r != ST_IDLE) && (i_cmd.data[0] == OUTPUT) |->
      !((i_cmd.op == CMD_OUT_SEQ_WRITE) || (i_cmd.op == CMD_OUT_SEQ_READ)))
  else $error("alb_editor_counters: command while a conversion runs");

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance |-> (int'(i_read_session) < SESSIONS))
  else $error("alb_editor_counters: session %0d out of range", i_read_session);

  a_advance_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && advance_r |-> (read_index != advance_index_r))
  else $error("alb_editor_counters: session %0d read before its advance", read_index);

  a_answer_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |=> !o_rsp_valid)
  else $error("alb_editor_counters: answer held for two cycles");

  // Digits stay decimal
  for (genvar digit = 0; digit < SEQ_DIGITS; digit++) begin : g_digit
    a_decimal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_advance |-> (o_read_value[digit*BCD_W+:BCD_W] <= BCD_W'(9)))
    else $error("alb_editor_counters: digit %0d of session %0d not decimal", digit, i_read_session);
  end
`endif

endmodule
