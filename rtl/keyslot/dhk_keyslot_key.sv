// Shared secret K, leaving through the memory unmask point or the key bus.
module dhk_keyslot_key
  import dhk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_key_valid,  // K from the selection or from G
    input key_sh_t i_key,

    input logic        i_mem_start,  // unmask K towards memory
    input logic        i_bus_start,  // offer K on the key bus
    input tag_t        i_tag,
    input logic        i_clear,      // abort, soft reset or sweep
    input logic        i_stop,       // job stopped, its K is dropped
    input logic [31:0] i_timeout,

    // Memory path
    output logic o_mem_valid,
    output key_t o_mem,

    // Key bus
    output logic    o_kb_valid,
    input  logic    i_kb_ready,
    output key_sh_t o_kb_shares,
    output tag_t    o_kb_tag,

    output logic o_done,        // K delivered, taken or withdrawn on timeout
    output logic o_kb_timeout,
    output logic o_busy
);

  // KEY REGISTERS
  key_sh_t key_r;
  key_sh_t key_nxt;
  logic held_r;  // key_r holds shares
  logic held_nxt;
  logic key_drop;

  // MEMORY PATH
  // The unmask point registers its enable, so K is presented from the cycle after
  // the enable and the combined value appears one cycle later.
  logic mem_en_r;
  logic mem_open_r;
  logic mem_valid_r;
  key_t mem_key;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r <= 1'b0;
      mem_open_r <= 1'b0;
      mem_valid_r <= 1'b0;
    end else begin
      mem_en_r <= i_mem_start && !i_clear;
      mem_open_r <= mem_en_r;
      mem_valid_r <= mem_open_r;
    end
  end

  dhk_unmask_bool #(
      .WIDTH(256)
  ) u_unmask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (mem_en_r),
      .i_x    (key_r),
      .o_x    (mem_key)
  );

  // KEY BUS
  logic kb_valid_r;
  logic kb_valid_nxt;
  logic [31:0] remaining_r;
  logic [31:0] remaining_nxt;
  tag_t tag_r;
  tag_t tag_nxt;
  logic kb_timeout_nxt;
  logic kb_taken;
  logic kb_withdraw;

  assign kb_taken = kb_valid_r && i_kb_ready;
  assign kb_withdraw = kb_valid_r && !i_kb_ready && (i_clear || remaining_r <= 32'd1);

  always_comb begin
    kb_valid_nxt = kb_valid_r;
    remaining_nxt = remaining_r;
    tag_nxt = tag_r;
    kb_timeout_nxt = 1'b0;
    if (i_bus_start && !i_clear) begin
      kb_valid_nxt = 1'b1;
      remaining_nxt = i_timeout;
      tag_nxt = i_tag;
    end else if (kb_taken || kb_withdraw) begin
      kb_valid_nxt = 1'b0;
      remaining_nxt = '0;
      tag_nxt = '0;
      kb_timeout_nxt = !kb_taken && !i_clear;
    end else if (kb_valid_r) begin
      remaining_nxt = remaining_r - 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kb_valid_r <= 1'b0;
      remaining_r <= '0;
      tag_r <= '0;
      o_kb_timeout <= 1'b0;
      o_done <= 1'b0;
    end else begin
      kb_valid_r <= kb_valid_nxt;
      remaining_r <= remaining_nxt;
      tag_r <= tag_nxt;
      o_kb_timeout <= kb_timeout_nxt;
      o_done <= mem_open_r || kb_taken || (kb_withdraw && !i_clear);
    end
  end

  for (genvar i = 0; i < SHARES; i++) begin : g_bus_gate
    dhk_share_gate #(
        .WIDTH(256)
    ) u_gate (
        .i_en(kb_valid_r),
        .i_x (key_r[i]),
        .o_x (o_kb_shares[i])
    );
  end

  // KEY UPDATE
  // K is cleared once the unmask point has taken it, or when an offer ends. A clear
  // during the memory path waits for it, because a started K burst must finish.
  // A stopped job drops its K, also one that dhk_pams or G gives after the stop. The
  // drain lasts until their enable windows have closed, so no K can arrive after it.
  // An offer keeps its shares until it ends on its own.
  assign key_drop = (i_clear || (i_stop && !kb_valid_r)) && !mem_en_r && !mem_open_r;

  always_comb begin
    key_nxt  = key_r;
    held_nxt = held_r;
    if (i_key_valid) begin
      key_nxt  = i_key;
      held_nxt = 1'b1;
    end
    if (mem_open_r || kb_taken || kb_withdraw || key_drop) begin
      key_nxt  = '0;
      held_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    key_r <= key_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= held_nxt;
    end
  end

  assign o_mem_valid = mem_valid_r;
  assign o_mem = mem_key;
  assign o_kb_valid = kb_valid_r;
  assign o_kb_tag = tag_r;
  // The unmask output holds K while mem_valid_r is high, so the clock must run one more
  // cycle to clear it, also when an abort has already released the sequencer's wait.
  // A K held at a stop keeps the clock for the cycle that drops it, because the unit
  // is otherwise gated through the drain.
  assign o_busy = kb_valid_r || mem_en_r || mem_open_r || mem_valid_r || (i_stop && held_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kb_valid_r && !i_kb_ready && !kb_withdraw
      |=> kb_valid_r && $stable(
      o_kb_shares
  ) && $stable(
      o_kb_tag
  ));

  a_kb_drop_after_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kb_taken |=> !kb_valid_r);

  a_kb_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !kb_valid_r |-> o_kb_shares == '0 && o_kb_tag == '0);

  a_key_still_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key_valid |-> !o_busy);

  a_kb_one_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bus_start |-> !kb_valid_r && !i_mem_start);

  a_key_cleared_after_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kb_taken || kb_withdraw |=> key_r == '0);

  a_key_cleared_after_unmask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_open_r |=> key_r == '0);

  a_mem_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mem_valid_r |-> o_mem == '0);

  a_idle_without_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> o_mem == '0);

  a_key_dropped_at_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop && !kb_valid_r && !mem_en_r && !mem_open_r |=> key_r == '0 && !held_r);
`endif

endmodule
