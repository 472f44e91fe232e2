// Drain multiply checker: factor staging and factor store ownership.
module cpn_wr_mul_sva #(
    parameter int WORD_W     = 256,
    parameter int STORE_BITS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                2:0] fq_tail,
    input logic [                2:0] fq_take,
    input logic [                2:0] fq_done,
    input logic [                2:0] fq_head,
    input logic                       discard,
    input logic                       fct_valid,
    input logic                       fct_ready,
    input logic [       2*WORD_W-1:0] fct_data,
    input logic                       dm_req,
    input logic                       dm_grant,
    input logic                       dm_second,
    input logic [      16*WORD_W-1:0] drain_b,
    input logic                       st_uncorr,
    input logic                       st_low_uncorr,
    input logic                       proc_reissue,
    input logic [     STORE_BITS-1:0] proc_store,
    input logic                       alloc_take,
    input logic                       alloc_ok,
    input logic [     STORE_BITS-1:0] alloc_store,
    input logic [(1<<STORE_BITS)-1:0] st_free,
    input logic                       release0,
    input logic [     STORE_BITS-1:0] release_store0,
    input logic                       release1,
    input logic [     STORE_BITS-1:0] release_store1
);

  localparam int BEAT_W = 2 * WORD_W;

  // STAGING
  // Every queued burst holds a buffer, and bursts are taken, stored and issued in order.
  wire [2:0] queued = fq_tail - fq_head;
  wire [2:0] taking = fq_take - fq_head;
  wire [2:0] stored = fq_done - fq_head;
  staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued <= 3'd4 && taking <= queued && stored <= taking);
  halves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_req && dm_grant && !dm_second |=> dm_req && dm_second);

  // FACTOR MODEL
  // The checker keeps the beats taken at the factor port itself. Discard
  // acts a cycle after the port: beats taken then are dropped, and so is
  // every beat kept before. A new burst takes the next sixteen beats, eight
  // a half, and its second half moves past them. A new burst issued while
  // writes are discarded carries no factors and is not compared, and neither
  // is a half whose store read was uncorrectable, which the unit reports and
  // sends out as read. The stores of new bursts are kept in allocation
  // order, and a new burst must issue from the oldest.
  localparam int MODEL_BEATS = 64;
  logic discard_late;
  logic [BEAT_W-1:0] model_beat[MODEL_BEATS];
  int model_in;
  int model_out;
  logic model_second;
  logic [16*WORD_W-1:0] model_half;
  logic [STORE_BITS-1:0] model_store[$];
  wire fct_take = fct_valid && fct_ready;
  wire burst_take = dm_req && dm_grant;
  wire new_take = burst_take && !proc_reissue;

  always_comb begin
    for (int beat = 0; beat < 8; beat++)
    model_half[beat*BEAT_W+:BEAT_W] = model_beat[(model_out+8*int'(model_second)+beat)%MODEL_BEATS];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_late <= 1'b0;
      model_in     <= 0;
      model_out    <= 0;
      model_second <= 1'b0;
      model_store.delete();
    end else begin
      discard_late <= discard;
      if (burst_take) model_second <= !model_second;
      if (fct_take && !discard_late) begin
        model_beat[model_in%MODEL_BEATS] <= fct_data;
        model_in <= model_in + 1;
      end
      if (new_take && model_second) begin
        model_out <= model_out + 16;
        if (model_store.size() != 0) void'(model_store.pop_front());
      end
      if (discard_late) begin
        model_in  <= 0;
        model_out <= 0;
      end
      if (alloc_take) model_store.push_back(alloc_store);
    end
  end

  factors_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) model_in - model_out <= MODEL_BEATS);
  a_factor_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_take && !discard_late |-> model_in - model_out >= 16 &&
      (drain_b == model_half || (model_second ? st_uncorr : st_low_uncorr)))
  else $error("multiply burst issued without the sixteen factor beats taken for it");
  a_store_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_take |-> model_store.size() != 0 && proc_store == model_store[0])
  else $error("new multiply burst issued from a store other than the oldest allocated");

  // STORES
  alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_ok);
  reissue_store_held :
  assert property (@(posedge clk) disable iff (!rst_n) dm_req && proc_reissue |->
      !st_free[proc_store]);
  release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release0 |-> !st_free[release_store0]) and (release1 |-> !st_free[release_store1]));

endmodule

bind cpn_wr_mul cpn_wr_mul_sva #(
    .WORD_W    (WORD_W),
    .STORE_BITS(STORE_BITS)
) u_cpn_wr_mul_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fq_tail(fq_tail),
    .fq_take(fq_take),
    .fq_done(fq_done),
    .fq_head(fq_head),
    .discard(discard),
    .fct_valid(fct_valid),
    .fct_ready(fct_ready),
    .fct_data(fct_data),
    .dm_req(dm_req),
    .dm_grant(dm_grant),
    .dm_second(dm_second),
    .drain_b(drain_b),
    .st_uncorr(st_uncorr),
    .st_low_uncorr(st_low_uncorr),
    .proc_reissue(proc_reissue),
    .proc_store(proc_store),
    .alloc_take(alloc_take),
    .alloc_ok(alloc_ok),
    .alloc_store(alloc_store),
    .st_free(st_free),
    .release0(release0),
    .release_store0(release_store0),
    .release1(release1),
    .release_store1(release_store1)
);
