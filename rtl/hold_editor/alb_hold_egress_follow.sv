// Followers in the egress: for every session the deadline of its oldest
// message still waiting in a slot or at the head of the writer's queue, and
// for every slot whether a later message of its session waits, with the
// effective deadline that the offer carries.
module alb_hold_egress_follow
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned SLOTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slots that may still be forwarded, their age order and descriptors
    input logic [SLOTS-1:0] i_waiting,
    input logic [SESSIONS-1:0] i_wanted,
    input logic [SLOTS-1:0] i_older[SLOTS],
    input logic [SLOTS-1:0] i_same_session[SLOTS],
    input hold_desc_t i_slot_desc[SLOTS],

    // Descriptor at the head of the writer's queue
    input logic i_head_valid,
    input hold_desc_t i_head,

    // Followers toward the scheduler, and the offered slot's deadline
    input logic [$clog2(SLOTS)-1:0] i_offer_slot,
    output logic [SESSIONS-1:0] o_follow_valid,
    output logic [TIME_W-1:0] o_follow_deadline[SESSIONS],
    output logic o_new_has_follower,
    output logic [TIME_W-1:0] o_new_deadline
);

  localparam int unsigned CTX_W = $clog2(SESSIONS);

  logic [SLOTS-1:0] oldest_waiting;
  logic [SLOTS-1:0] has_follower;
  logic [SLOTS-1:0] behind[SLOTS];
  logic [TIME_W-1:0] next_deadline[SLOTS];
  logic [TIME_W-1:0] clear_by[SLOTS];
  logic [TIME_W-1:0] clear_early[SLOTS];
  logic [TIME_W-1:0] effective[SLOTS];
  logic [SLOTS-1:0] has_follower_r;
  logic [TIME_W-1:0] effective_r[SLOTS];
  logic head_waiting;
  logic [SESSIONS-1:0] follow_valid;
  logic [TIME_W-1:0] follow_deadline[SESSIONS];
  logic [SESSIONS-1:0] follow_valid_r;
  logic [TIME_W-1:0] follow_deadline_r[SESSIONS];
  hold_desc_t unused_head;
  hold_desc_t unused_slot_desc[SLOTS];

  assign unused_head = i_head;
  assign unused_slot_desc = i_slot_desc;

  // Deadline of the oldest waiting message of every session, a cycle late
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      oldest_waiting[i] = i_waiting[i];
      for (int j = 0; j < SLOTS; j++) begin
        if (j != i && i_waiting[j] && i_older[j][i] && i_same_session[i][j])
          oldest_waiting[i] = 1'b0;
      end
    end
    for (int s = 0; s < SESSIONS; s++) begin
      follow_deadline[s] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (oldest_waiting[i] && CTX_W'(i_slot_desc[i].session) == CTX_W'(s)) begin
          follow_deadline[s] = follow_deadline[s] | i_slot_desc[i].deadline;
        end
      end
    end

    // The descriptor at the head of the writer's queue is younger than every
    // slot, and counts where its session has no slot waiting
    head_waiting = i_head_valid && !i_head.garbled && !i_head.overflow;
    follow_valid = i_wanted;
    if (head_waiting && !i_wanted[CTX_W'(i_head.session)]) begin
      follow_valid[CTX_W'(i_head.session)]    = 1'b1;
      follow_deadline[CTX_W'(i_head.session)] = i_head.deadline;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_valid_r <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        follow_deadline_r[s] <= '0;
      end
    end else begin
      follow_valid_r    <= follow_valid;
      follow_deadline_r <= follow_deadline;
    end
  end

  // Whether the offered message has a later one of its session waiting,
  // and the deadline of the next one
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        behind[i][j] = (j != i) && i_waiting[j] && i_older[i][j] && i_same_session[i][j];
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      has_follower[i]  = (behind[i] != '0);
      next_deadline[i] = '0;
      for (int j = 0; j < SLOTS; j++) begin
        logic next;
        next = behind[i][j];
        for (int k = 0; k < SLOTS; k++) begin
          if (k != j && behind[i][k] && i_older[k][j]) next = 1'b0;
        end
        if (next) next_deadline[i] = next_deadline[i] | i_slot_desc[j].deadline;
      end
      if (!has_follower[i] && head_waiting && i_head.session == i_slot_desc[i].session) begin
        has_follower[i]  = 1'b1;
        next_deadline[i] = i_head.deadline;
      end
    end
  end
  // Effective deadline of every slot, a cycle late: its own, or the next
  // message's less its own beats and a cycle, whichever is earlier. It is
  // registered so that the offer only selects it.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      clear_by[i] = next_deadline[i] - TIME_W'(beats_of_length(i_slot_desc[i].length)) - TIME_W'(1);
      clear_early[i] = clear_by[i] - i_slot_desc[i].deadline;
      effective[i] = (has_follower[i] && clear_early[i][TIME_W-1]) ? clear_by[i] :
          i_slot_desc[i].deadline;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_follower_r <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        effective_r[i] <= '0;
      end
    end else begin
      has_follower_r <= has_follower;
      effective_r    <= effective;
    end
  end

  assign o_new_has_follower = has_follower_r[i_offer_slot];
  assign o_new_deadline = effective_r[i_offer_slot];

  assign o_follow_valid = follow_valid_r;
  assign o_follow_deadline = follow_deadline_r;

`ifndef SYNTHESIS
  a_follow_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_follow_valid != '0) |-> $past(
      i_wanted != '0 || i_head_valid
  ))
  else $error("alb_hold_egress_follow: follower without a waiting message");
`endif

endmodule
