// Least recently used way of each set

module ume_meta_lru #(
    parameter  int unsigned SETS  = 64,
    parameter  int unsigned WAYS  = 8,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Make a way the newest of its set, for an answer or an install
    input logic             i_touch,
    input logic [SET_W-1:0] i_touch_set,
    input logic [WAY_W-1:0] i_touch_way,
    input logic             i_install,
    input logic [SET_W-1:0] i_install_set,
    input logic [WAY_W-1:0] i_install_way,

    // Oldest way among the candidates of one set
    input  logic [SET_W-1:0] i_pick_set,
    input  logic [ WAYS-1:0] i_pick_cand,
    output logic             o_pick_any,
    output logic [WAY_W-1:0] o_pick_way
);

  typedef logic [WAY_W-1:0] age_t;

  // Each set holds the ages 0 (newest) to WAYS-1 (oldest) once each
  age_t [SETS-1:0][WAYS-1:0] age_r;

  // Register an answer's touch. It takes effect a cycle late, which can only make a
  // victim choice slightly stale, never wrong.
  logic touch_valid_r;
  logic [SET_W-1:0] touch_set_r;
  logic [WAY_W-1:0] touch_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_valid_r <= 1'b0;
    end else begin
      touch_valid_r <= i_touch;
    end
  end

  always_ff @(posedge i_clk) begin
    touch_set_r <= i_touch_set;
    touch_way_r <= i_touch_way;
  end

  // Age the ways that were newer than the touched one
  logic age_touch;
  logic [SET_W-1:0] age_set;
  logic [WAY_W-1:0] age_way;
  age_t [WAYS-1:0] touch_age;
  age_t touch_old;

  assign age_touch = touch_valid_r || i_install;
  assign age_set   = touch_valid_r ? touch_set_r : i_install_set;
  assign age_way   = touch_valid_r ? touch_way_r : i_install_way;

  always_comb begin
    touch_old = age_r[age_set][age_way];
    for (int w = 0; w < WAYS; w++) begin
      touch_age[w] = age_r[age_set][w];
      if (w == int'(age_way)) begin
        touch_age[w] = '0;
      end else if (age_r[age_set][w] < touch_old) begin
        touch_age[w] = age_r[age_set][w] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          age_r[s][w] <= age_t'(w);
        end
      end
    end else if (age_touch) begin
      age_r[age_set] <= touch_age;
    end
  end

  // Pick the candidate that is older than every other candidate
  logic [WAYS-1:0] pick_vec;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      pick_vec[w] = i_pick_cand[w];
      for (int v = 0; v < WAYS; v++) begin
        if (v != w && i_pick_cand[v] && !(age_r[i_pick_set][v] < age_r[i_pick_set][w])) begin
          pick_vec[w] = 1'b0;
        end
      end
    end
    o_pick_any = |pick_vec;
    o_pick_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (pick_vec[w]) o_pick_way = WAY_W'(w);
    end
  end

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_pick_set, i_pick_cand}
  ) |-> $onehot0(
      pick_vec
  ) && (o_pick_any == (|i_pick_cand)))
  else $error("lru: ages of a set are not distinct");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_install |-> !touch_valid_r)
  else $error("lru: answer and install touch the replacement state together");

endmodule
