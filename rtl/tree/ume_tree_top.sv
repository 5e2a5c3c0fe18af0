// Integrity tree top and retained flags

module ume_tree_top
  import ume_pkg::*;
#(
    parameter  int unsigned ERR_SOURCES  = 6,
    parameter  int unsigned MARK_SOURCES = 2,
    localparam int unsigned TOP_IDX_W    = $clog2(L6_NODES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cold_rst_n,

    // Walker read port, combinational
    input  level_t                     i_rd_level,
    input  logic       [TOP_IDX_W-1:0] i_rd_index,
    output tree_node_t                 o_rd_node,

    // Walker entry write
    input logic                   i_wr_valid,
    input level_t                 i_wr_level,
    input logic   [TOP_IDX_W-1:0] i_wr_index,
    input logic   [          2:0] i_wr_entry,
    input mac_t                   i_wr_mac,

    // Initialization node write
    input logic                       i_init_valid,
    input level_t                     i_init_level,
    input logic       [TOP_IDX_W-1:0] i_init_index,
    input tree_node_t                 i_init_node,

    // Major high-water mark, raised by several sources
    input  logic   [MARK_SOURCES-1:0] i_hwm_valid,
    input  major_t [MARK_SOURCES-1:0] i_hwm_value,
    output major_t                    o_hwm,

    // Flags
    input  logic i_tree_valid_set,
    input  logic i_tree_valid_clear,
    input  logic i_clean_set,
    input  logic i_clean_clear,
    output logic o_tree_valid,
    output logic o_clean,
    output logic o_locked,

    // Error log
    input  logic     [ERR_SOURCES-1:0] i_err_valid,
    input  err_evt_t [ERR_SOURCES-1:0] i_err,
    input  logic                       i_err_clear,
    output logic                       o_err_valid,
    output cause_e                     o_err_cause,
    output level_t                     o_err_level,
    output logic     [     ADDR_W-1:0] o_err_addr
);

  localparam level_t LEVEL_ROOT = 3'd0;
  localparam level_t LEVEL_6 = 3'd6;

  tree_node_t [L6_NODES-1:0] level6_r;
  mac_t [ROOT_ENTRIES-1:0] root_r;
  major_t hwm_r;
  logic tree_valid_r;
  logic clean_r;
  logic locked_r;
  logic err_valid_r;
  err_evt_t err_r;

  // Read mux
  always_comb begin
    o_rd_node = '0;
    case (i_rd_level)
      LEVEL_6: o_rd_node = level6_r[i_rd_index];
      default: begin
        for (int r = 0; r < ROOT_ENTRIES; r++) begin
          o_rd_node.entry[r] = mac_to_lanes(root_r[r]);
        end
      end
    endcase
  end

  // Tree storage
  // The initialization write comes first so that a walker entry write in
  // the same cycle lands on top of it.
  always_ff @(posedge i_clk) begin
    if (i_init_valid) begin
      case (i_init_level)
        LEVEL_6: level6_r[i_init_index] <= i_init_node;
        LEVEL_ROOT: begin
          for (int r = 0; r < ROOT_ENTRIES; r++) begin
            root_r[r] <= lanes_to_mac(i_init_node.entry[r]);
          end
        end
        default: ;
      endcase
    end
    if (i_wr_valid) begin
      case (i_wr_level)
        LEVEL_6: level6_r[i_wr_index].entry[i_wr_entry] <= mac_to_lanes(i_wr_mac);
        LEVEL_ROOT: root_r[i_wr_entry] <= i_wr_mac;
        default: ;
      endcase
    end
  end

  // Pick the highest raised mark
  // Every mark is compared with the held one and with each other mark at
  // once, because a chain of compares and picks misses the clock. Equal
  // marks go to the lower source.
  logic [MARK_SOURCES-1:0] mark_above;
  logic [MARK_SOURCES-1:0][MARK_SOURCES-1:0] mark_beats;
  logic [MARK_SOURCES-1:0] mark_take;
  major_t hwm_nxt;

  always_comb begin
    mark_beats = '1;
    for (int m = 0; m < MARK_SOURCES; m++) begin
      mark_above[m] = i_hwm_valid[m] && (i_hwm_value[m] > hwm_r);
      for (int n = m + 1; n < MARK_SOURCES; n++) begin
        mark_beats[m][n] = !i_hwm_valid[n] || (i_hwm_value[m] >= i_hwm_value[n]);
        mark_beats[n][m] = !i_hwm_valid[m] || (i_hwm_value[m] < i_hwm_value[n]);
      end
    end
  end

  always_comb begin
    hwm_nxt = '0;
    for (int m = 0; m < MARK_SOURCES; m++) begin
      mark_take[m] = mark_above[m] && (&mark_beats[m]);
      hwm_nxt |= mark_take[m] ? i_hwm_value[m] : '0;
    end
  end

  // High-water mark
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      hwm_r <= '0;
    end else if (mark_take != '0) begin
      hwm_r <= hwm_nxt;
    end
  end

  // Tree-valid and clean flags
  // A warm reset that arrives without a clean quiesce drops tree-valid,
  // because dirty metadata was lost with the caches.
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      tree_valid_r <= 1'b0;
      clean_r <= 1'b0;
    end else if (!i_rst_n) begin
      if (!clean_r) begin
        tree_valid_r <= 1'b0;
      end
    end else begin
      if (i_tree_valid_clear) begin
        tree_valid_r <= 1'b0;
      end else if (i_tree_valid_set) begin
        tree_valid_r <= 1'b1;
      end
      if (i_clean_clear) begin
        clean_r <= 1'b0;
      end else if (i_clean_set) begin
        clean_r <= 1'b1;
      end
    end
  end

  // Pick the first error of the cycle
  logic any_err;
  logic any_locking;
  err_evt_t first_err;

  always_comb begin
    any_err = 1'b0;
    any_locking = 1'b0;
    first_err = '0;
    for (int s = ERR_SOURCES - 1; s >= 0; s--) begin
      if (i_err_valid[s]) begin
        any_err   = 1'b1;
        first_err = i_err[s];
        if (i_err[s].cause inside {CAUSE_DATA_TAG, CAUSE_TREE_MAC, CAUSE_REENC_TAG, CAUSE_DN_FATAL}) begin
          any_locking = 1'b1;
        end
      end
    end
  end

  // Lock and error log
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      locked_r <= 1'b0;
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      if (any_locking) begin
        locked_r <= 1'b1;
      end
      if (any_err && (!err_valid_r || i_err_clear)) begin
        err_valid_r <= 1'b1;
        err_r <= first_err;
      end else if (i_err_clear) begin
        err_valid_r <= 1'b0;
      end
    end
  end

  assign o_hwm = hwm_r;
  assign o_tree_valid = tree_valid_r;
  assign o_clean = clean_r;
  assign o_locked = locked_r;
  assign o_err_valid = err_valid_r;
  assign o_err_cause = err_r.cause;
  assign o_err_level = err_r.level;
  assign o_err_addr = err_r.addr;

  // Invariants
  property p_lock_holds;
    @(posedge i_clk) disable iff (!i_cold_rst_n) (locked_r && i_cold_rst_n) |=> locked_r;
  endproperty
  a_lock_holds :
  assert property (p_lock_holds);

  property p_log_kept;
    @(posedge i_clk) disable iff (!i_cold_rst_n)
      (err_valid_r && !i_err_clear && i_cold_rst_n) |=> (err_valid_r && ($past(
        err_r
    ) == err_r));
  endproperty
  a_log_kept :
  assert property (p_log_kept);

  property p_walker_level;
    @(posedge i_clk) disable iff (!i_cold_rst_n)
      i_wr_valid |-> (i_wr_level inside {LEVEL_ROOT, LEVEL_6});
  endproperty
  a_walker_level :
  assert property (p_walker_level);

  a_mark_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_cold_rst_n) $onehot0(mark_take));

  a_mark_take_higher :
  assert property (@(posedge i_clk) disable iff (!i_cold_rst_n) (mark_take != '0) |-> (hwm_nxt > hwm_r));

  // Sizes
  initial begin
    if (ROOT_ENTRIES != L6_NODES) $error("the root must hold one entry per level-6 node");
    if (ROOT_ENTRIES != TREE_ARITY) $error("root entries are addressed like node entries");
  end

endmodule
