// Client-out copy stream: while the copy is on, every client-out beat is also
// offered to the host. The beat from the client-out editor is shown on both
// ports at once, each port takes it under its own handshake, and the editor
// moves on only once both have it, so no beat is buffered. We sample the enable
// when a message's first beat is offered and keep it to the message's tlast, so
// the copy never holds part of a message.
module alb_host_copy
  import alb_ptr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,

    // From the client-out editor
    input  logic                 s_tvalid,
    output logic                 s_tready,
    input  logic [   DATA_W-1:0] s_tdata,
    input  logic [   KEEP_W-1:0] s_tkeep,
    input  logic                 s_tlast,
    input  logic [SESSION_W-1:0] s_tuser,

    // Client out
    output logic                 m_client_tvalid,
    input  logic                 m_client_tready,
    output logic [   DATA_W-1:0] m_client_tdata,
    output logic [   KEEP_W-1:0] m_client_tkeep,
    output logic                 m_client_tlast,
    output logic [SESSION_W-1:0] m_client_tuser,

    // Copy toward the host
    output logic                 m_copy_tvalid,
    input  logic                 m_copy_tready,
    output logic [   DATA_W-1:0] m_copy_tdata,
    output logic [   KEEP_W-1:0] m_copy_tkeep,
    output logic                 m_copy_tlast,
    output logic [SESSION_W-1:0] m_copy_tuser
);

  logic client_done_r;
  logic copy_done_r;
  logic client_take;
  logic copy_take;
  logic in_message_r;
  logic copy_on_r;
  logic copy_on;
  logic beat_release;

  // Enable as sampled for the message on offer
  assign copy_on = in_message_r ? copy_on_r : i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_message_r <= 1'b0;
      copy_on_r <= 1'b1;
    end else begin
      if (beat_release && s_tlast) begin
        in_message_r <= 1'b0;
      end else if (s_tvalid) begin
        in_message_r <= 1'b1;
      end
      copy_on_r <= copy_on;
    end
  end

  // Offer the beat to each port that has not taken it yet
  assign m_client_tvalid = s_tvalid && !client_done_r;
  assign m_copy_tvalid = s_tvalid && copy_on && !copy_done_r;
  assign client_take = m_client_tvalid && m_client_tready;
  assign copy_take = m_copy_tvalid && m_copy_tready;
  assign s_tready = (client_done_r || m_client_tready) &&
      (!copy_on || copy_done_r || m_copy_tready);
  assign beat_release = s_tvalid && s_tready;

  assign m_client_tdata = s_tdata;
  assign m_client_tkeep = s_tkeep;
  assign m_client_tlast = s_tlast;
  assign m_client_tuser = s_tuser;
  assign m_copy_tdata = s_tdata;
  assign m_copy_tkeep = s_tkeep;
  assign m_copy_tlast = s_tlast;
  assign m_copy_tuser = s_tuser;

  // Ports that have taken the current beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_done_r <= 1'b0;
      copy_done_r   <= 1'b0;
    end else if (beat_release) begin
      client_done_r <= 1'b0;
      copy_done_r   <= 1'b0;
    end else begin
      client_done_r <= client_done_r || client_take;
      copy_done_r   <= copy_done_r || copy_take;
    end
  end

`ifndef SYNTHESIS
  // Upstream holds its beat until both ports have it
  a_source_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s_tvalid && !s_tready) |=> (s_tvalid && $stable(
      {s_tdata, s_tkeep, s_tlast, s_tuser}
  )))
  else $error("alb_host_copy: client-out beat changed before both ports took it");

  // A port never takes one beat twice
  a_done_only_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (client_done_r || copy_done_r) |-> s_tvalid)
  else $error("alb_host_copy: a port is marked done without a beat");
  a_not_both_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(client_done_r && copy_done_r))
  else $error("alb_host_copy: both ports done but the beat was not released");

  // Messages left open on each port, seen from the ports alone
  logic client_open_r;
  logic copy_open_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_open_r <= 1'b0;
      copy_open_r   <= 1'b0;
    end else begin
      if (client_take) client_open_r <= !m_client_tlast;
      if (copy_take) copy_open_r <= !m_copy_tlast;
    end
  end

  // The copy is switched between messages only
  a_copy_keeps_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (copy_open_r && s_tvalid) |->
      (m_copy_tvalid || copy_done_r))
  else $error("alb_host_copy: copy stopped inside a message");
  a_copy_starts_with_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (client_open_r && !copy_open_r && !client_done_r && !copy_done_r) |-> !m_copy_tvalid)
  else $error("alb_host_copy: copy started inside a message");

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(m_client_tvalid || m_copy_tvalid))
  else $error("alb_host_copy: tvalid in reset");
`endif

endmodule
