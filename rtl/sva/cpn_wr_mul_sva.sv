// Drain multiply checker: factor staging and factor store ownership.
module cpn_wr_mul_sva #(
    parameter int WORD_W     = 256,
    parameter int STORE_BITS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                4:0] fct_count,
    input logic                       discard,
    input logic                       fct_valid,
    input logic                       fct_ready,
    input logic [       2*WORD_W-1:0] fct_data,
    input logic                       dm_req,
    input logic                       dm_grant,
    input logic                       dm_second,
    input logic [      16*WORD_W-1:0] drain_b,
    input logic                       proc_reissue,
    input logic [     STORE_BITS-1:0] proc_store,
    input logic                       alloc_take,
    input logic                       alloc_ok,
    input logic [(1<<STORE_BITS)-1:0] st_free,
    input logic                       release0,
    input logic [     STORE_BITS-1:0] release_store0,
    input logic                       release1,
    input logic [     STORE_BITS-1:0] release_store1
);

  localparam int BEAT_W = 2 * WORD_W;

  // STAGING
  staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fct_count <= 5'd16);
  halves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_req && dm_grant && !dm_second |=> dm_req && dm_second);

  // FACTOR MODEL
  // The checker stages the beats taken at the factor port itself. Discard
  // acts a cycle after the port: beats taken then are dropped, and so is
  // every beat staged before. A new burst takes the sixteen beats staged,
  // eight a half, and its second half frees them. A new burst issued while
  // writes are discarded carries no factors and is not compared.
  logic discard_late;
  logic [BEAT_W-1:0] model_beat[16];
  int model_count;
  logic model_second;
  logic [16*WORD_W-1:0] model_half;
  wire fct_take = fct_valid && fct_ready;
  wire burst_take = dm_req && dm_grant;
  wire new_take = burst_take && !proc_reissue;

  always_comb begin
    for (int beat = 0; beat < 8; beat++)
    model_half[beat*BEAT_W+:BEAT_W] = model_beat[8*int'(model_second)+beat];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_late <= 1'b0;
      model_count  <= 0;
      model_second <= 1'b0;
    end else begin
      discard_late <= discard;
      if (burst_take) model_second <= !model_second;
      if (fct_take && model_count < 16) begin
        model_beat[model_count] <= fct_data;
        model_count <= model_count + 1;
      end
      if (new_take && model_second || discard_late) model_count <= 0;
    end
  end

  a_factor_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_take && !discard_late |-> model_count == 16 && drain_b == model_half)
  else $error("multiply burst issued without the sixteen factor beats taken for it");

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
    .fct_count(fct_count),
    .discard(discard),
    .fct_valid(fct_valid),
    .fct_ready(fct_ready),
    .fct_data(fct_data),
    .dm_req(dm_req),
    .dm_grant(dm_grant),
    .dm_second(dm_second),
    .drain_b(drain_b),
    .proc_reissue(proc_reissue),
    .proc_store(proc_store),
    .alloc_take(alloc_take),
    .alloc_ok(alloc_ok),
    .st_free(st_free),
    .release0(release0),
    .release_store0(release_store0),
    .release1(release1),
    .release_store1(release_store1)
);
