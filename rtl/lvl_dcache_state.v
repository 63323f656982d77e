// L1D line state and PLRU bits, held in flops.
`include "lvl_defs.vh"

module lvl_dcache_state (
    input clk,
    input rst,

    // READ PORTS: load pipe 0, load pipe 1, third tag copy
    // Each port takes the set of the next cycle's read and returns it a cycle
    // later.
    input      [           3*`LVL_SET_W-1:0] rd_set_next,
    output     [3*`LVL_WAYS*`LVL_MESI_W-1:0] rd_state,
    output     [          3*`LVL_PLRU_W-1:0] rd_plru,

    // FILL INSTALL
    input                   fil_valid,
    input [ `LVL_SET_W-1:0] fil_set,
    input [ `LVL_WAY_W-1:0] fil_way,
    input [`LVL_MESI_W-1:0] fil_state,
    input                   fil_pf,

    // VICTIM INVALIDATE
    input                  vic_valid,
    input [`LVL_SET_W-1:0] vic_set,
    input [`LVL_WAY_W-1:0] vic_way,

    // PROBE DOWNGRADE OR INVALIDATE
    input                   psw_valid,
    input [ `LVL_SET_W-1:0] psw_set,
    input [ `LVL_WAY_W-1:0] psw_way,
    input [`LVL_MESI_W-1:0] psw_state,

    // DRAIN E TO M
    input                  dsw_valid,
    input [`LVL_SET_W-1:0] dsw_set,
    input [`LVL_WAY_W-1:0] dsw_way,

    // LOAD HITS
    input [             1:0] hit_valid,
    input [2*`LVL_SET_W-1:0] hit_set,
    input [2*`LVL_WAY_W-1:0] hit_way,

    // PREFETCHED LINES FOUND BY LOADS
    output reg [1:0] pf_useful,

    // SKIPPED WAY OF EACH LOAD PIPE, valid after this cycle's writes
    input  [2*`LVL_SET_W-1:0] skip_set,
    input  [  `LVL_WAY_W-1:0] skip_way,
    output [             1:0] skip_valid
);

  localparam SET_STATE_W = `LVL_WAYS * `LVL_MESI_W;
  localparam TOUCHES = 4;

  reg [SET_STATE_W-1:0] state_reg[0:`LVL_SETS-1];
  reg [`LVL_PLRU_W-1:0] plru_reg [0:`LVL_SETS-1];
  reg [  `LVL_WAYS-1:0] pf_reg   [0:`LVL_SETS-1];

  // PLRU TREE
  // Node 0 is the root, nodes 1 and 2 cover ways 0-3 and 4-7, nodes 3 to 6
  // cover way pairs. A set bit points the victim search to the upper half.
  function [`LVL_PLRU_W-1:0] plru_touch;
    input [`LVL_PLRU_W-1:0] bits;
    input [`LVL_WAY_W-1:0] way;
    begin
      plru_touch = bits;
      plru_touch[0] = !way[2];
      plru_touch[1+way[2]] = !way[1];
      plru_touch[3+way[2:1]] = !way[0];
    end
  endfunction

  genvar port;

  // SKIPPED WAY STATE
  // The fill is left out, because a way counts as skipped only in a set
  // other than the fill's. The writers are taken in the order of the update
  // below.
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_skip
      wire [`LVL_SET_W-1:0] set = skip_set[port*`LVL_SET_W+:`LVL_SET_W];
      wire [`LVL_MESI_W-1:0] stored = state_reg[set][skip_way*`LVL_MESI_W+:`LVL_MESI_W];
      wire dsw_here = dsw_valid && (dsw_set == set) && (dsw_way == skip_way);
      wire vic_here = vic_valid && (vic_set == set) && (vic_way == skip_way);
      wire psw_here = psw_valid && (psw_set == set) && (psw_way == skip_way);
      wire [`LVL_MESI_W-1:0] next = psw_here ? psw_state :
                                    vic_here ? `LVL_MESI_I :
                                    dsw_here ? `LVL_MESI_M : stored;
      assign skip_valid[port] = (next != `LVL_MESI_I);
    end
  endgenerate

  // PLRU TOUCH CHAIN
  // Touches to one set in one cycle are applied in port order, and the last
  // port's result is written, so none is lost.
  reg [    TOUCHES-1:0] touch_valid;
  reg [ `LVL_SET_W-1:0] touch_set   [0:TOUCHES-1];
  reg [ `LVL_WAY_W-1:0] touch_way   [0:TOUCHES-1];
  reg [`LVL_PLRU_W-1:0] touch_bits  [0:TOUCHES-1];
  integer first, second;

  always @* begin
    touch_valid[0] = hit_valid[0];
    touch_set[0]   = hit_set[0+:`LVL_SET_W];
    touch_way[0]   = hit_way[0+:`LVL_WAY_W];
    touch_valid[1] = hit_valid[1];
    touch_set[1]   = hit_set[`LVL_SET_W+:`LVL_SET_W];
    touch_way[1]   = hit_way[`LVL_WAY_W+:`LVL_WAY_W];
    touch_valid[2] = dsw_valid;
    touch_set[2]   = dsw_set;
    touch_way[2]   = dsw_way;
    touch_valid[3] = fil_valid && (fil_state != `LVL_MESI_I);
    touch_set[3]   = fil_set;
    touch_way[3]   = fil_way;
    for (second = 0; second < TOUCHES; second = second + 1) begin
      touch_bits[second] = plru_reg[touch_set[second]];
      for (first = 0; first <= second; first = first + 1) begin
        if (touch_valid[first] && (touch_set[first] == touch_set[second])) begin
          touch_bits[second] = plru_touch(touch_bits[second], touch_way[first]);
        end
      end
    end
  end

  // READS
  // Each port reads its set a cycle ahead into flops. The writes of that
  // cycle are registered too and applied to the word in the read cycle, in
  // the order of the update below, so the late write and set inputs reach
  // only flops and the outputs leave from flops through a short override.
  reg                   dsw_valid_reg;
  reg [ `LVL_SET_W-1:0] dsw_set_reg;
  reg [ `LVL_WAY_W-1:0] dsw_way_reg;
  reg                   vic_valid_reg;
  reg [ `LVL_SET_W-1:0] vic_set_reg;
  reg [ `LVL_WAY_W-1:0] vic_way_reg;
  reg                   psw_valid_reg;
  reg [ `LVL_SET_W-1:0] psw_set_reg;
  reg [ `LVL_WAY_W-1:0] psw_way_reg;
  reg [`LVL_MESI_W-1:0] psw_state_reg;
  reg                   fil_valid_reg;
  reg [ `LVL_SET_W-1:0] fil_set_reg;
  reg [ `LVL_WAY_W-1:0] fil_way_reg;
  reg [`LVL_MESI_W-1:0] fil_state_reg;
  reg [    TOUCHES-1:0] touch_valid_reg;
  reg [ `LVL_SET_W-1:0] touch_set_reg   [0:TOUCHES-1];
  reg [ `LVL_WAY_W-1:0] touch_way_reg   [0:TOUCHES-1];
  integer last;

  always @(posedge clk) begin
    if (rst) begin
      dsw_valid_reg   <= 1'b0;
      vic_valid_reg   <= 1'b0;
      psw_valid_reg   <= 1'b0;
      fil_valid_reg   <= 1'b0;
      touch_valid_reg <= {TOUCHES{1'b0}};
    end else begin
      dsw_valid_reg   <= dsw_valid;
      vic_valid_reg   <= vic_valid;
      psw_valid_reg   <= psw_valid;
      fil_valid_reg   <= fil_valid;
      touch_valid_reg <= touch_valid;
    end
  end

  always @(posedge clk) begin
    dsw_set_reg   <= dsw_set;
    dsw_way_reg   <= dsw_way;
    vic_set_reg   <= vic_set;
    vic_way_reg   <= vic_way;
    psw_set_reg   <= psw_set;
    psw_way_reg   <= psw_way;
    psw_state_reg <= psw_state;
    fil_set_reg   <= fil_set;
    fil_way_reg   <= fil_way;
    fil_state_reg <= fil_state;
    for (last = 0; last < TOUCHES; last = last + 1) begin
      touch_set_reg[last] <= touch_set[last];
      touch_way_reg[last] <= touch_way[last];
    end
  end

  generate
    for (port = 0; port < 3; port = port + 1) begin : g_read
      wire [`LVL_SET_W-1:0] set_next = rd_set_next[port*`LVL_SET_W+:`LVL_SET_W];
      reg [ `LVL_SET_W-1:0] set_reg;
      reg [SET_STATE_W-1:0] state_word_reg;
      reg [`LVL_PLRU_W-1:0] plru_word_reg;
      reg [SET_STATE_W-1:0] state_word;
      reg [`LVL_PLRU_W-1:0] plru_word;
      integer way, index;

      always @(posedge clk) begin
        if (rst) begin
          set_reg        <= {`LVL_SET_W{1'b0}};
          state_word_reg <= {SET_STATE_W{1'b0}};
          plru_word_reg  <= {`LVL_PLRU_W{1'b0}};
        end else begin
          set_reg        <= set_next;
          state_word_reg <= state_reg[set_next];
          plru_word_reg  <= plru_reg[set_next];
        end
      end

      always @* begin
        state_word = state_word_reg;
        for (way = 0; way < `LVL_WAYS; way = way + 1) begin
          if (dsw_valid_reg && (dsw_set_reg == set_reg) && (dsw_way_reg == way[`LVL_WAY_W-1:0])) begin
            state_word[way*`LVL_MESI_W+:`LVL_MESI_W] = `LVL_MESI_M;
          end
          if (vic_valid_reg && (vic_set_reg == set_reg) && (vic_way_reg == way[`LVL_WAY_W-1:0])) begin
            state_word[way*`LVL_MESI_W+:`LVL_MESI_W] = `LVL_MESI_I;
          end
          if (psw_valid_reg && (psw_set_reg == set_reg) && (psw_way_reg == way[`LVL_WAY_W-1:0])) begin
            state_word[way*`LVL_MESI_W+:`LVL_MESI_W] = psw_state_reg;
          end
          if (fil_valid_reg && (fil_set_reg == set_reg) && (fil_way_reg == way[`LVL_WAY_W-1:0])) begin
            state_word[way*`LVL_MESI_W+:`LVL_MESI_W] = fil_state_reg;
          end
        end

        plru_word = plru_word_reg;
        for (index = 0; index < TOUCHES; index = index + 1) begin
          if (touch_valid_reg[index] && (touch_set_reg[index] == set_reg)) begin
            plru_word = plru_touch(plru_word, touch_way_reg[index]);
          end
        end
      end

      assign rd_state[port*SET_STATE_W+:SET_STATE_W] = state_word;
      assign rd_plru[port*`LVL_PLRU_W+:`LVL_PLRU_W]  = plru_word;
    end
  endgenerate

  // PREFETCHED BIT CLEAR BY LOADS
  // A load hit is registered and clears the bit a cycle later, which keeps
  // the bit array off the tag compare. A later load of the line reads the
  // cleared bit, and two loads that find one line in one cycle count once.
  reg  [           1:0] seen_valid_reg;
  reg  [`LVL_SET_W-1:0] seen_set_reg   [0:1];
  reg  [`LVL_WAY_W-1:0] seen_way_reg   [0:1];
  wire [           1:0] seen_pf;
  wire [           1:0] fill_seen;

  always @(posedge clk) begin
    if (rst) begin
      seen_valid_reg <= 2'b00;
    end else begin
      seen_valid_reg <= hit_valid;
    end
  end

  always @(posedge clk) begin
    seen_set_reg[0] <= hit_set[0+:`LVL_SET_W];
    seen_set_reg[1] <= hit_set[`LVL_SET_W+:`LVL_SET_W];
    seen_way_reg[0] <= hit_way[0+:`LVL_WAY_W];
    seen_way_reg[1] <= hit_way[`LVL_WAY_W+:`LVL_WAY_W];
  end

  generate
    for (port = 0; port < 2; port = port + 1) begin : g_seen
      assign seen_pf[port] = seen_valid_reg[port] && pf_reg[seen_set_reg[port]][seen_way_reg[port]];
      assign fill_seen[port] = seen_valid_reg[port] && (seen_set_reg[port] == fil_set) &&
                               (seen_way_reg[port] == fil_way);
    end
  endgenerate

  wire seen_same = (seen_set_reg[0] == seen_set_reg[1]) && (seen_way_reg[0] == seen_way_reg[1]);

  always @(posedge clk) begin
    if (rst) begin
      pf_useful <= 2'd0;
    end else begin
      pf_useful <= (seen_pf == 2'b11) ? (seen_same ? 2'd1 : 2'd2) : {1'b0, |seen_pf};
    end
  end

  // An install sets the bit of a prefetch and keeps it on an upgrade of a
  // prefetched line that no load has read yet.
  wire fil_pf_next = (fil_state != `LVL_MESI_I) &&
                     (fil_pf || (pf_reg[fil_set][fil_way] && !(|fill_seen)));

  // STATE AND PLRU UPDATE
  // The writers never meet on one way (locks, reservations and the probe
  // exclusion keep them apart), and the fill is applied last.
  integer set_index, touch;
  always @(posedge clk) begin
    if (rst) begin
      for (set_index = 0; set_index < `LVL_SETS; set_index = set_index + 1) begin
        state_reg[set_index] <= {SET_STATE_W{1'b0}};
        plru_reg[set_index]  <= {`LVL_PLRU_W{1'b0}};
        pf_reg[set_index]    <= {`LVL_WAYS{1'b0}};
      end
    end else begin
      for (touch = 0; touch < 2; touch = touch + 1) begin
        if (seen_valid_reg[touch]) begin
          pf_reg[seen_set_reg[touch]][seen_way_reg[touch]] <= 1'b0;
        end
      end
      if (dsw_valid) begin
        state_reg[dsw_set][dsw_way*`LVL_MESI_W+:`LVL_MESI_W] <= `LVL_MESI_M;
      end
      if (vic_valid) begin
        state_reg[vic_set][vic_way*`LVL_MESI_W+:`LVL_MESI_W] <= `LVL_MESI_I;
        pf_reg[vic_set][vic_way] <= 1'b0;
      end
      if (psw_valid) begin
        state_reg[psw_set][psw_way*`LVL_MESI_W+:`LVL_MESI_W] <= psw_state;
        if (psw_state == `LVL_MESI_I) begin
          pf_reg[psw_set][psw_way] <= 1'b0;
        end
      end
      if (fil_valid) begin
        state_reg[fil_set][fil_way*`LVL_MESI_W+:`LVL_MESI_W] <= fil_state;
        pf_reg[fil_set][fil_way] <= fil_pf_next;
      end
      for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
        if (touch_valid[touch]) begin
          plru_reg[touch_set[touch]] <= touch_bits[touch];
        end
      end
    end
  end

endmodule
