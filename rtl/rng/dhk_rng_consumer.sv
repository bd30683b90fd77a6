// Consumer registers of the random source, loaded from the keystream at their offsets.
module dhk_rng_consumer
  import dhk_pkg::*;
  import dhk_rng_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,         // RNG_CLEAR accepted
    input  logic      [      STREAM_W-1:0] i_stream,
    input  rng_load_t                      i_load,
    output logic      [RAND_W_MKECCAK-1:0] o_rand_mkeccak,
    output logic      [   RAND_W_PAMS-1:0] o_rand_pams,
    output logic      [ RAND_W_DECODE-1:0] o_rand_decode,
    output logic      [    RAND_W_CBD-1:0] o_rand_cbd,
    output logic      [RAND_W_KEYSLOT-1:0] o_rand_keyslot
);

  localparam int unsigned CONSUMER_BITS = RAND_W_MKECCAK + RAND_W_PAMS + RAND_W_DECODE +
      RAND_W_CBD + RAND_W_KEYSLOT;

  // STEERING
  // Each register starts where the registers ahead of it in rng_load_t end. The slices are
  // ORed under the load flags, because shifters on the summed offsets were far larger.
  localparam rng_load_t AHEAD_PAMS = '{mkeccak: 1'b1, default: 1'b0};
  localparam rng_load_t AHEAD_DECODE = '{mkeccak: 1'b1, pams: 1'b1, default: 1'b0};
  localparam rng_load_t AHEAD_CBD = '{keyslot: 1'b0, cbd: 1'b0, default: 1'b1};
  localparam rng_load_t AHEAD_KEYSLOT = '{keyslot: 1'b0, default: 1'b1};

  logic [RAND_W_PAMS-1:0] stream_pams;
  logic [RAND_W_DECODE-1:0] stream_decode;
  logic [RAND_W_CBD-1:0] stream_cbd;
  logic [RAND_W_KEYSLOT-1:0] stream_keyslot;

  assign stream_pams = RAND_W_PAMS'(steer(i_stream, i_load, AHEAD_PAMS));
  assign stream_decode = RAND_W_DECODE'(steer(i_stream, i_load, AHEAD_DECODE));
  assign stream_cbd = RAND_W_CBD'(steer(i_stream, i_load, AHEAD_CBD));
  assign stream_keyslot = RAND_W_KEYSLOT'(steer(i_stream, i_load, AHEAD_KEYSLOT));

  // REGISTERS
  logic [RAND_W_MKECCAK-1:0] rand_mkeccak_r;
  logic [RAND_W_PAMS-1:0] rand_pams_r;
  logic [RAND_W_DECODE-1:0] rand_decode_r;
  logic [RAND_W_CBD-1:0] rand_cbd_r;
  logic [RAND_W_KEYSLOT-1:0] rand_keyslot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rand_mkeccak_r <= '0;
      rand_pams_r <= '0;
      rand_decode_r <= '0;
      rand_cbd_r <= '0;
      rand_keyslot_r <= '0;
    end else begin
      if (i_load.mkeccak) rand_mkeccak_r <= i_stream[RAND_W_MKECCAK-1:0];
      if (i_load.pams) rand_pams_r <= stream_pams;
      if (i_load.decode) rand_decode_r <= stream_decode;
      if (i_load.cbd) rand_cbd_r <= stream_cbd;
      if (i_load.keyslot) rand_keyslot_r <= stream_keyslot;
    end
  end

  assign o_rand_mkeccak = rand_mkeccak_r;
  assign o_rand_pams = rand_pams_r;
  assign o_rand_decode = rand_decode_r;
  assign o_rand_cbd = rand_cbd_r;
  assign o_rand_keyslot = rand_keyslot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // steered buses against a shift by the summed widths
  function automatic logic [STREAM_W-1:0] shifted(rng_load_t ahead);
    return i_stream >> consumer_bits(rng_load_t'(i_load & ahead));
  endfunction

  logic [RAND_W_PAMS-1:0] shifted_pams;
  logic [RAND_W_DECODE-1:0] shifted_decode;
  logic [RAND_W_CBD-1:0] shifted_cbd;
  logic [RAND_W_KEYSLOT-1:0] shifted_keyslot;

  always_comb begin
    shifted_pams = RAND_W_PAMS'(shifted(AHEAD_PAMS));
    shifted_decode = RAND_W_DECODE'(shifted(AHEAD_DECODE));
    shifted_cbd = RAND_W_CBD'(shifted(AHEAD_CBD));
    shifted_keyslot = RAND_W_KEYSLOT'(shifted(AHEAD_KEYSLOT));
  end

  a_steer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {stream_pams, stream_decode, stream_cbd, stream_keyslot} ==
      {shifted_pams, shifted_decode, shifted_cbd, shifted_keyslot});
  logic [CONSUMER_BITS-1:0] registers;

  assign registers = {rand_mkeccak_r, rand_pams_r, rand_decode_r, rand_cbd_r, rand_keyslot_r};

  a_still_without_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load == '0 && !i_clear |=> $stable(
      registers
  ));
`endif

endmodule
