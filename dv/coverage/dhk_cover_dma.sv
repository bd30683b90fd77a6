// Cover points of the AXI4 manager: reads in flight, 4 KB boundaries, error responses.
module dhk_cover_dma #(
    parameter int unsigned READS_MAX = 8
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_ar_done,
    input logic       i_r_done,
    input logic       i_r_last,
    input logic [1:0] i_r_resp,
    input logic       i_b_done,
    input logic [1:0] i_b_resp,
    input logic       i_ring_read,        // descriptor fetch taken into the AR stage
    input logic       i_read_start,
    input logic       i_read_accept,
    input logic [8:0] i_read_beats,
    input logic [7:0] i_read_left,
    input logic [8:0] i_read_page_left,
    input logic       i_ring_write,       // record taken into the AW stage
    input logic       i_write_start,
    input logic       i_write_accept,
    input logic [8:0] i_write_beats,
    input logic [7:0] i_write_left,
    input logic [8:0] i_write_page_left,
    input logic       i_drop,             // command dropped while busy
    input logic       i_key_drop          // K address withdrawn by a stop
);

  // Place of a burst in its transfer, kept until its response
  typedef enum logic [1:0] {
    PLACE_ONLY,
    PLACE_FIRST,
    PLACE_MIDDLE,
    PLACE_LAST
  } place_e;

  // BURST PLACES
  logic read_fresh;  // no burst of the read transfer accepted yet
  logic write_fresh;
  place_e read_place;
  place_e write_place;
  place_e read_order[$];
  place_e write_order[$];
  logic read_error;  // error seen on a beat of the burst in flight
  int unsigned reads_out;

  always_comb begin
    if (read_fresh && i_read_beats == 9'(i_read_left)) read_place = PLACE_ONLY;
    else if (read_fresh) read_place = PLACE_FIRST;
    else if (i_read_beats == 9'(i_read_left)) read_place = PLACE_LAST;
    else read_place = PLACE_MIDDLE;
    if (write_fresh && i_write_beats == 9'(i_write_left)) write_place = PLACE_ONLY;
    else if (write_fresh) write_place = PLACE_FIRST;
    else if (i_write_beats == 9'(i_write_left)) write_place = PLACE_LAST;
    else write_place = PLACE_MIDDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_fresh  <= 1'b0;
      write_fresh <= 1'b0;
      read_order.delete();
      write_order.delete();
      read_error <= 1'b0;
      reads_out  <= 0;
    end else begin
      if (i_read_start) read_fresh <= 1'b1;
      else if (i_read_accept) read_fresh <= 1'b0;
      if (i_write_start) write_fresh <= 1'b1;
      else if (i_write_accept) write_fresh <= 1'b0;

      if (i_ring_read) read_order.push_back(PLACE_ONLY);
      else if (i_read_accept) read_order.push_back(read_place);
      if (i_ring_write) write_order.push_back(PLACE_ONLY);
      else if (i_write_accept) write_order.push_back(write_place);

      if (i_r_done && i_r_last && read_order.size() != 0) void'(read_order.pop_front());
      if (i_b_done && write_order.size() != 0) void'(write_order.pop_front());
      if (i_r_done) read_error <= !i_r_last && (read_error || i_r_resp != 2'b00);

      reads_out <= reads_out + int'(i_ar_done) - int'(i_r_done && i_r_last);
    end
  end

  // RESPONSES BY PLACE
  logic   read_failed;
  logic   write_failed;
  place_e read_head;
  place_e write_head;

  assign read_failed = i_rst_n && i_r_done && i_r_last && (read_error || i_r_resp != 2'b00);
  assign write_failed = i_rst_n && i_b_done && i_b_resp != 2'b00;
  assign read_head = read_order.size() != 0 ? read_order[0] : PLACE_ONLY;
  assign write_head = write_order.size() != 0 ? write_order[0] : PLACE_ONLY;

  // COVER POINTS
  c_axi_reads_max :
  cover property (@(posedge i_clk) i_rst_n && reads_out == READS_MAX);

  c_axi_read_ends_at_4k :
  cover property (@(posedge i_clk) i_read_accept && i_read_beats == i_read_page_left
      && i_read_beats == 9'(i_read_left));
  c_axi_read_split_at_4k :
  cover property (@(posedge i_clk) i_read_accept && i_read_beats == i_read_page_left
      && i_read_beats < 9'(i_read_left));
  c_axi_write_ends_at_4k :
  cover property (@(posedge i_clk) i_write_accept && i_write_beats == i_write_page_left
      && i_write_beats == 9'(i_write_left));
  c_axi_write_split_at_4k :
  cover property (@(posedge i_clk) i_write_accept && i_write_beats == i_write_page_left
      && i_write_beats < 9'(i_write_left));

  c_axi_read_error_first :
  cover property (@(posedge i_clk) read_failed && read_head == PLACE_FIRST);
  c_axi_read_error_middle :
  cover property (@(posedge i_clk) read_failed && read_head == PLACE_MIDDLE);
  c_axi_read_error_last :
  cover property (@(posedge i_clk) read_failed && read_head == PLACE_LAST);
  c_axi_write_error_first :
  cover property (@(posedge i_clk) write_failed && write_head == PLACE_FIRST);
  c_axi_write_error_middle :
  cover property (@(posedge i_clk) write_failed && write_head == PLACE_MIDDLE);
  c_axi_write_error_last :
  cover property (@(posedge i_clk) write_failed && write_head == PLACE_LAST);

  // REFUSED WORK
  c_dma_command_while_busy :
  cover property (@(posedge i_clk) i_rst_n && i_drop);
  c_dma_key_withdrawn :
  cover property (@(posedge i_clk) i_rst_n && i_key_drop);

endmodule

bind dhk_dma dhk_cover_dma #(
    .READS_MAX(AXI_READS_MAX)
) u_cover_dma (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ar_done        (o_axi_arvalid && i_axi_arready),
    .i_r_done         (i_axi_rvalid && o_axi_rready),
    .i_r_last         (i_axi_rlast),
    .i_r_resp         (i_axi_rresp),
    .i_b_done         (i_axi_bvalid && o_axi_bready),
    .i_b_resp         (i_axi_bresp),
    .i_ring_read      (ar_load && ar_host_pick),
    .i_read_start     (u_read_burst.i_start),
    .i_read_accept    (read_burst_accept),
    .i_read_beats     (u_read_burst.beats),
    .i_read_left      (8'(u_read_burst.left_r)),
    .i_read_page_left (u_read_burst.page_left),
    .i_ring_write     (aw_load && aw_host_pick),
    .i_write_start    (u_write_burst.i_start),
    .i_write_accept   (write_burst_accept),
    .i_write_beats    (u_write_burst.beats),
    .i_write_left     (8'(u_write_burst.left_r)),
    .i_write_page_left(u_write_burst.page_left),
    .i_drop           (i_cmd_valid && !cmd_take),
    .i_key_drop       (aw_key_drop)
);
