`include "vq_assert.svh"

module vq_pattern_pairs
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*;
#(
    // an opening event more than one window after the start restarts the
    // episode when set, and changes nothing when clear
    parameter bit LATE_RESTART = 1'b1,
    // the control word stores L - S
    parameter bit KEEP_LAST = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SYMBOLS-1:0][GEN_W-1:0] gen_i,

    input logic                 init_i,
    input logic [PAT_SET_W-1:0] init_set_i,

    input logic                       req_i,
    input logic       [PAT_SET_W-1:0] set_i,
    input pat_event_t                 event_i,
    input logic       [   SPAN_W-1:0] step_i,

    output pat_access_t access_o,
    output logic        eviction_o
);

  // stage k holds the slot k cycles after it entered the tracker; this
  // module takes it at stage 3 and updates the set at stage 7
  localparam int unsigned INPUT = 3;
  localparam int unsigned FIRST = INPUT + 1;
  localparam int unsigned READ = INPUT + 2;
  localparam int unsigned UPDATE = 7;

  typedef struct packed {
    logic [PAT_SET_W-1:0] set;
    pat_event_t           ev;
    logic [SPAN_W-1:0]    step;
  } stage_t;

  logic   [UPDATE:FIRST] req_q;
  logic   [UPDATE:FIRST] same_prev_q;
  stage_t [UPDATE:FIRST] stage_q;

  logic                  same_prev;

  assign same_prev = req_i && req_q[FIRST] && (set_i == stage_q[FIRST].set);

  // the event flags decide evictions and resynchronization closes, so the
  // whole line is reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= '0;
      same_prev_q <= '0;
      stage_q     <= '0;
    end else begin
      req_q       <= {req_q[UPDATE-1:FIRST], req_i};
      same_prev_q <= {same_prev_q[UPDATE-1:FIRST], same_prev};
      stage_q     <= {stage_q[UPDATE-1:FIRST], {set_i, event_i, step_i}};
    end
  end

  // tracker clock, the carry into the upper part a cycle late; the upper
  // part plus one is kept beside it for the deadline compares
  logic [ CLOCK_LOW_W-1:0] clock_low_q;
  logic                    clock_carry_q;
  logic [CLOCK_HIGH_W-1:0] clock_high_q;
  logic [CLOCK_HIGH_W-1:0] clock_high_next_q;
  logic [   CLOCK_LOW_W:0] clock_sum;
  logic [ CLOCK_LOW_W-1:0] low4_q;
  logic [ CLOCK_LOW_W-1:0] low5_q;
  logic [     CLOCK_W-1:0] clock5;
  logic [     CLOCK_W-1:0] clock6_q;
  logic [     CLOCK_W-1:0] clock7_q;

  assign clock_sum = {1'b0, clock_low_q} + (CLOCK_LOW_W + 1)'(step_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_low_q       <= '0;
      clock_carry_q     <= 1'b0;
      clock_high_q      <= '0;
      clock_high_next_q <= CLOCK_HIGH_W'(1);
    end else begin
      clock_low_q       <= clock_sum[CLOCK_LOW_W-1:0];
      clock_carry_q     <= clock_sum[CLOCK_LOW_W];
      clock_high_q      <= clock_high_q + CLOCK_HIGH_W'(clock_carry_q);
      clock_high_next_q <= clock_high_next_q + CLOCK_HIGH_W'(clock_carry_q);
    end
  end

  assign clock5 = {clock_high_q, low5_q};

  always_ff @(posedge clk_i) begin
    low4_q   <= clock_sum[CLOCK_LOW_W-1:0];
    low5_q   <= low4_q;
    clock6_q <= clock5;
    clock7_q <= clock6_q;
  end

  // deadline C + W of an opening event, the carry into the upper part a cycle
  // late
  logic [CLOCK_LOW_W:0] deadline_low6_q;
  logic [  CLOCK_W-1:0] deadline7_q;

  always_ff @(posedge clk_i) begin
    deadline_low6_q <= {1'b0, clock5[CLOCK_LOW_W-1:0]} +
                       (CLOCK_LOW_W + 1)'(stage_q[READ].ev.window);
    deadline7_q <= {
      clock6_q[CLOCK_W-1:CLOCK_LOW_W] + CLOCK_HIGH_W'(deadline_low6_q[CLOCK_LOW_W]),
      deadline_low6_q[CLOCK_LOW_W-1:0]
    };
  end

  // symbol generations at stage 5, kept by the tracker for both tables
  logic [GEN_W-1:0] event_gen;
  logic [GEN_W-1:0] event_gen6_q;
  logic [GEN_W-1:0] event_gen7_q;

  assign event_gen = gen_i[stage_q[READ].ev.symbol];

  always_ff @(posedge clk_i) begin
    event_gen6_q <= event_gen;
    event_gen7_q <= event_gen6_q;
  end

  // pair table; without L - S the stored word leaves its field out
  localparam int unsigned STORED_EPISODE_W = $bits(pat_episode_t) - (KEEP_LAST ? 0 : OFFSET_W);
  localparam int unsigned STORED_WAY_W = PARTICIPANT_W + SYMBOL_W + 2 * STORED_EPISODE_W;
  localparam int unsigned STORED_W = PAT_WAYS * STORED_WAY_W;

  logic      [ STORED_W-1:0] ram_rdata;
  logic      [ STORED_W-1:0] ram_wdata;
  pat_set_t                  ram_set;
  logic                      write_q;
  pat_word_t                 word8_q;
  logic                      req8_q;
  logic      [PAT_SET_W-1:0] set8_q;

  if (KEEP_LAST) begin : g_last
    assign ram_set   = pat_set_t'(ram_rdata);
    assign ram_wdata = STORED_W'(word8_q.data);
  end else begin : g_no_last
    always_comb begin
      logic [STORED_WAY_W-1:0] stored;
      ram_set   = '0;
      ram_wdata = '0;
      for (int w = 0; w < PAT_WAYS; w++) begin
        stored = ram_rdata[w*STORED_WAY_W+:STORED_WAY_W];
        {ram_set[w].participant, ram_set[w].symbol, ram_set[w].episode[1].opened,
         ram_set[w].episode[1].gen, ram_set[w].episode[1].start, ram_set[w].episode[1].deadline,
         ram_set[w].episode[0].opened, ram_set[w].episode[0].gen, ram_set[w].episode[0].start,
         ram_set[w].episode[0].deadline} = stored;
        ram_wdata[w*STORED_WAY_W+:STORED_WAY_W] = {
          word8_q.data[w].participant,
          word8_q.data[w].symbol,
          word8_q.data[w].episode[1].opened,
          word8_q.data[w].episode[1].gen,
          word8_q.data[w].episode[1].start,
          word8_q.data[w].episode[1].deadline,
          word8_q.data[w].episode[0].opened,
          word8_q.data[w].episode[0].gen,
          word8_q.data[w].episode[0].start,
          word8_q.data[w].episode[0].deadline
        };
      end
    end
  end

  vq_ram_1r1w #(
      .WIDTH       (STORED_W),
      .DEPTH       (PAT_SETS),
      .READ_LATENCY(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_q || init_i),
      .waddr_i(init_i ? init_set_i : set8_q),
      .wdata_i(init_i ? '0 : ram_wdata),
      .re_i   (req_i),
      .raddr_i(set_i),
      .rdata_o(ram_rdata)
  );

  // stage 5: time left and age of every episode of the word read, and the
  // generations of its symbols. D - C must lie in [0, 2^31), and since
  // D - S < 2^31 the low bits of C - S are then the whole age.
  logic [PAT_WAYS-1:0][GEN_W-1:0] way_gen;

  typedef struct packed {
    logic                   live;
    logic                   borrow;
    logic [CLOCK_LOW_W-1:0] left_low;
    logic                   high_same;
    logic                   high_next;
    logic [SPAN_W-1:0]      age;
  } partial_t;

  partial_t [PAT_WAYS-1:0][1:0] partial5;
  logic     [PAT_WAYS-1:0]      match5;
  pat_set_t                     set6_q;
  partial_t [PAT_WAYS-1:0][1:0] partial6_q;
  logic     [PAT_WAYS-1:0]      match6_q;

  always_comb begin
    for (int w = 0; w < PAT_WAYS; w++) begin
      way_gen[w] = gen_i[ram_set[w].symbol];
      match5[w]  = (ram_set[w].participant == stage_q[READ].ev.participant) &&
                   (ram_set[w].symbol == stage_q[READ].ev.symbol);
      for (int e = 0; e < 2; e++) begin
        partial5[w][e].live = ram_set[w].episode[e].opened &&
                              (ram_set[w].episode[e].gen == way_gen[w]);
        {partial5[w][e].borrow, partial5[w][e].left_low} = split_difference(
            ram_set[w].episode[e].deadline[CLOCK_LOW_W-1:0], clock5[CLOCK_LOW_W-1:0]);
        partial5[w][e].high_same = ram_set[w].episode[e].deadline[CLOCK_W-1:CLOCK_LOW_W] ==
                                   clock_high_q;
        partial5[w][e].high_next = ram_set[w].episode[e].deadline[CLOCK_W-1:CLOCK_LOW_W] ==
                                   clock_high_next_q;
        partial5[w][e].age = SPAN_W'(split_difference(CLOCK_LOW_W'(clock5[SPAN_W-1:0]), CLOCK_LOW_W
                                                      '(ram_set[w].episode[e].start[SPAN_W-1:0])));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    set6_q     <= ram_set;
    partial6_q <= partial5;
    match6_q   <= match5;
  end

  // stage 6: whether each episode is open, the deadline of each way and
  // their order. A way goes first when each of its open deadlines is matched
  // by a later or equal one of the other way, which is the compare of the
  // later deadlines without forming them first.
  pat_way_view_t [PAT_WAYS-1:0] view6;
  pat_word_t                    derived6;

  always_comb begin
    for (int w = 0; w < PAT_WAYS; w++) begin
      view6[w] = '0;
      view6[w].match = match6_q[w];
      for (int e = 0; e < 2; e++) begin
        view6[w].episode[e].open = partial6_q[w][e].live &&
            (partial6_q[w][e].borrow ? partial6_q[w][e].high_next : partial6_q[w][e].high_same) &&
            !partial6_q[w][e].left_low[CLOCK_LOW_W-1];
        view6[w].episode[e].remaining = partial6_q[w][e].left_low[SPAN_W-1:0];
        view6[w].episode[e].age = partial6_q[w][e].age;
      end
    end
  end

  always_comb begin
    logic                                        both;
    logic [PAT_WAYS-1:0][1:0][PAT_WAYS-1:0][1:0] not_later;
    logic                                        covered;
    logic                                        first;
    derived6.data = set6_q;
    derived6.view.way = view6;
    for (int w = 0; w < PAT_WAYS; w++) begin
      both = view6[w].episode[0].open && view6[w].episode[1].open;
      if (both) begin
        derived6.view.way[w].remaining =
            (view6[w].episode[0].remaining > view6[w].episode[1].remaining) ?
            view6[w].episode[0].remaining : view6[w].episode[1].remaining;
      end else begin
        derived6.view.way[w].remaining = view6[w].episode[0].open ?
            view6[w].episode[0].remaining : view6[w].episode[1].remaining;
      end
    end
    for (int i = 0; i < PAT_WAYS; i++) begin
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < PAT_WAYS; j++) begin
          for (int b = 0; b < 2; b++) begin
            not_later[i][a][j][b] = view6[i].episode[a].remaining <= view6[j].episode[b].remaining;
          end
        end
      end
    end
    derived6.view.earlier = '0;
    for (int i = 0; i < PAT_WAYS; i++) begin
      for (int j = i + 1; j < PAT_WAYS; j++) begin
        first = 1'b1;
        for (int a = 0; a < 2; a++) begin
          covered = 1'b0;
          for (int b = 0; b < 2; b++) begin
            covered = covered || (view6[j].episode[b].open && not_later[i][a][j][b]);
          end
          first = first && (!view6[i].episode[a].open || covered);
        end
        derived6.view.earlier[pair_index(i, j)] = first;
      end
    end
  end

  // copies of the word written while a read is in flight, each kept at the
  // clock of the slot that is being updated, like the write stage itself
  pat_event_t                ev;
  logic       [  SPAN_W-1:0] step_next;
  logic                      kill;
  logic       [SYMBOL_W-1:0] kill_symbol;

  assign ev          = stage_q[UPDATE].ev;
  assign step_next   = stage_q[UPDATE-1].step;
  assign kill        = ev.resync;
  assign kill_symbol = ev.symbol;

  function automatic pat_word_t rekey(input pat_word_t word,
                                      input logic [PARTICIPANT_W-1:0] participant,
                                      input logic [SYMBOL_W-1:0] symbol);
    pat_word_t result;
    result = word;
    for (int w = 0; w < PAT_WAYS; w++) begin
      result.view.way[w].match = (word.data[w].participant == participant) &&
                                 (word.data[w].symbol == symbol);
    end
    return result;
  endfunction

  localparam int unsigned COPY_FIRST = INPUT;

  // The write stage is moved on to the next clock once for every copy, and
  // the set compare selects after the subtracts, because the compare's
  // fan-out ahead of them was the tracker's longest path.
  pat_word_t ahead;

  assign ahead = advance(word8_q, step_next, kill, kill_symbol);

  logic      [UPDATE-1:COPY_FIRST] copy_hit;
  logic      [UPDATE-1:COPY_FIRST] copy_valid;
  pat_word_t [UPDATE-1:COPY_FIRST] copy_word;
  logic      [     UPDATE-1:FIRST] copy_valid_q;
  pat_word_t [     UPDATE-1:FIRST] copy_word_q;

  always_comb begin
    logic      [    PAT_SET_W-1:0] set;
    logic      [PARTICIPANT_W-1:0] participant;
    logic      [     SYMBOL_W-1:0] symbol;
    logic                          req;
    logic                          held;
    pat_word_t                     source;
    for (int k = COPY_FIRST; k < UPDATE; k++) begin
      if (k == COPY_FIRST) begin
        set = set_i;
        participant = event_i.participant;
        symbol = event_i.symbol;
        req = req_i;
        held = 1'b0;
        source = word8_q;
      end else begin
        set = stage_q[k].set;
        participant = stage_q[k].ev.participant;
        symbol = stage_q[k].ev.symbol;
        req = req_q[k];
        held = copy_valid_q[k];
        source = copy_word_q[k];
      end
      copy_hit[k] = req && req8_q && (set8_q == set);
      copy_valid[k] = copy_hit[k] || held;
      copy_word[k] = copy_hit[k] ? rekey(ahead, participant, symbol) :
          advance(source, step_next, kill, kill_symbol);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
    end else begin
      copy_valid_q <= copy_valid[UPDATE-2:COPY_FIRST];
    end
  end

  always_ff @(posedge clk_i) begin
    copy_word_q <= copy_word[UPDATE-2:COPY_FIRST];
  end

  // values of stage 7 formed a cycle early: the fresh deadline seen from
  // the next slot, and whether the next slot has the same key
  logic [SPAN_W:0] fresh6;
  logic [SPAN_W:0] fresh7_q;
  logic            same_key7_q;

  assign fresh6 = {1'b0, SPAN_W'(stage_q[UPDATE-1].ev.window)} - {1'b0, stage_q[UPDATE-2].step};

  always_ff @(posedge clk_i) begin
    fresh7_q <= fresh6;
    same_key7_q <= (stage_q[UPDATE-1].ev.participant == stage_q[UPDATE-2].ev.participant) &&
                   (stage_q[UPDATE-1].ev.symbol == stage_q[UPDATE-2].ev.symbol);
  end

  // stage 7: the update, of the word that in_word_q selected a cycle before
  vq_side_e  side;
  vq_side_e  other;
  logic      link;
  pat_word_t in_word_q;
  pat_word_t in_word;

  assign side    = ev.side;
  assign other   = vq_side_e'(!ev.side);
  assign link    = same_prev_q[UPDATE];
  assign in_word = in_word_q;

  logic [PAT_WAYS-1:0] free;
  logic [PAT_WAYS-1:0] own;
  logic [PAT_WAYS-1:0] extend;
  logic [PAT_WAYS-1:0] keep_other;
  logic [PAT_WAYS-1:0] lowest_free;
  logic [PAT_WAYS-1:0] earliest;
  logic [PAT_WAYS-1:0] counted_way;
  logic [PAT_WAYS-1:0] read_way;
  logic [PAT_WAYS-1:0] take;
  logic [PAT_WAYS-1:0] late;
  logic                ignore;
  logic                has_own;
  logic                any_free;
  logic                allocate;
  logic                evict;

  always_comb begin
    logic first;
    for (int w = 0; w < PAT_WAYS; w++) begin
      free[w] = !in_word.view.way[w].episode[0].open && !in_word.view.way[w].episode[1].open;
      own[w] = in_word.view.way[w].match && !free[w];
      extend[w] = in_word.view.way[w].episode[side].open &&
                  (in_word.view.way[w].episode[side].age <= SPAN_W'(ev.window));
      late[w] = own[w] && in_word.view.way[w].episode[side].open && !extend[w];
      keep_other[w] = own[w] && in_word.view.way[w].episode[other].open;
      counted_way[w] = in_word.view.way[w].match && in_word.view.way[w].episode[side].open;
      read_way[w] = (ev.read_way == PAT_WAY_W'(w));
    end
    lowest_free = free & ~(free - PAT_WAYS'(1));
    for (int i = 0; i < PAT_WAYS; i++) begin
      first = 1'b1;
      for (int j = 0; j < PAT_WAYS; j++) begin
        if (j != i) begin
          first = first && goes_before(in_word.view.earlier, i, j);
        end
      end
      earliest[i] = first;
    end
    has_own = |own;
    any_free = |free;
    ignore = ev.opening && !LATE_RESTART && (late != '0);
    allocate = ev.opening && !has_own;
    evict = allocate && !any_free;
    if (ev.opening) begin
      take = has_own ? own : any_free ? lowest_free : earliest;
    end else if (ev.counted) begin
      take = counted_way;
    end else if (ev.read) begin
      take = read_way;
    end else begin
      take = '0;
    end
  end

  // deadline compares for the order bits of the way taken by an opening event
  logic [PAT_WAYS-1:0]               window_not_later;
  logic [PAT_WAYS-1:0]               window_earlier;
  logic [PAT_WAYS-1:0][PAT_WAYS-1:0] other_not_later;
  logic [PAT_WAYS-1:0][PAT_WAYS-1:0] other_earlier;
  logic [PAT_WAYS-1:0]               window_later;

  always_comb begin
    for (int j = 0; j < PAT_WAYS; j++) begin
      window_not_later[j] = SPAN_W'(ev.window) <= in_word.view.way[j].remaining;
      window_earlier[j] = SPAN_W'(ev.window) < in_word.view.way[j].remaining;
      window_later[j] = SPAN_W'(ev.window) > in_word.view.way[j].episode[other].remaining;
      for (int c = 0; c < PAT_WAYS; c++) begin
        other_not_later[c][j] = in_word.view.way[c].episode[other].remaining <=
                                in_word.view.way[j].remaining;
        other_earlier[c][j] = in_word.view.way[c].episode[other].remaining <
                              in_word.view.way[j].remaining;
      end
    end
  end

  pat_word_t word8;
  logic      write8;

  always_comb begin
    logic keep;
    logic taken_not_later;
    logic taken_earlier;
    keep = 1'b0;
    taken_not_later = 1'b0;
    taken_earlier = 1'b0;
    word8 = advance(in_word, step_next, kill, kill_symbol);
    for (int w = 0; w < PAT_WAYS; w++) begin
      word8.view.way[w].match = (in_word.data[w].participant == stage_q[UPDATE-1].ev.participant) &&
                                (in_word.data[w].symbol == stage_q[UPDATE-1].ev.symbol);
    end

    // opening event: restart or extend the episode of the way taken
    if (ev.opening && !ignore) begin
      for (int w = 0; w < PAT_WAYS; w++) begin
        if (take[w]) begin
          if (!own[w]) begin
            word8.data[w].participant = ev.participant;
            word8.data[w].symbol = ev.symbol;
            word8.data[w].episode[other] = '0;
            word8.view.way[w].episode[other].open = 1'b0;
            word8.view.way[w].match = same_key7_q;
          end
          word8.data[w].episode[side].opened   = 1'b1;
          word8.data[w].episode[side].deadline = deadline7_q;
          if (own[w] && extend[w]) begin
            word8.data[w].episode[side].last =
                KEEP_LAST ? OFFSET_W'(in_word.view.way[w].episode[side].age) : '0;
          end else begin
            word8.data[w].episode[side].gen = event_gen7_q;
            word8.data[w].episode[side].start = clock7_q;
            word8.data[w].episode[side].last = '0;
            word8.view.way[w].episode[side].age = step_next;
          end
          word8.view.way[w].episode[side].open = !fresh7_q[SPAN_W];
          word8.view.way[w].episode[side].remaining = fresh7_q[SPAN_W-1:0];
          keep = keep_other[w] && !window_later[w];
          word8.view.way[w].remaining = keep ? word8.view.way[w].episode[other].remaining :
                                               fresh7_q[SPAN_W-1:0];
        end
      end
      for (int i = 0; i < PAT_WAYS; i++) begin
        for (int j = i + 1; j < PAT_WAYS; j++) begin
          if (take[i]) begin
            taken_not_later = window_not_later[j] && (!keep_other[i] || other_not_later[i][j]);
            word8.view.earlier[pair_index(i, j)] = taken_not_later;
          end else if (take[j]) begin
            taken_earlier = window_earlier[i] && (!keep_other[j] || other_earlier[j][i]);
            word8.view.earlier[pair_index(i, j)] = !taken_earlier;
          end
        end
      end
    end

    // scrub: clear every closed episode
    if (ev.scrub) begin
      for (int w = 0; w < PAT_WAYS; w++) begin
        for (int e = 0; e < 2; e++) begin
          if (!in_word.view.way[w].episode[e].open) begin
            word8.data[w].episode[e] = '0;
          end
        end
      end
    end
  end

  assign write8 = req_q[UPDATE] && (ev.opening || ev.scrub);

  // the access as the totals see it
  pat_access_t access8;

  always_comb begin
    logic [PAT_WAY_W-1:0] way;
    way = '0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      if (take[w]) begin
        way = PAT_WAY_W'(w);
      end
    end
    access8 = '0;
    if (req_q[UPDATE]) begin
      if (ev.opening && ignore) begin
        access8.action = ACT_NONE;
      end else if (ev.opening) begin
        access8.action = (has_own && extend[way]) ? ACT_EXTEND : ACT_RESTART;
      end else if (ev.counted && (counted_way != '0) && (ev.qty != '0)) begin
        access8.action = ACT_COUNT;
      end else if (ev.read) begin
        access8.action = ACT_READ;
      end
    end
    access8.set = stage_q[UPDATE].set;
    access8.way = way;
    access8.side = side;
    access8.open = in_word.view.way[way].episode[side].open;
    access8.gen = in_word.data[way].episode[side].gen;
    access8.participant = in_word.data[way].participant;
    access8.symbol = in_word.data[way].symbol;
    access8.age = in_word.view.way[way].episode[side].age;
    access8.remaining = in_word.view.way[way].episode[side].remaining;
    access8.last = in_word.data[way].episode[side].last;
    access8.qty = ev.qty;
    access8.level = ev.level;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req8_q     <= 1'b0;
      write_q    <= 1'b0;
      eviction_o <= 1'b0;
      access_o   <= '0;
    end else begin
      req8_q     <= req_q[UPDATE];
      write_q    <= write8;
      eviction_o <= req_q[UPDATE] && evict;
      access_o   <= access8;
    end
  end

  always_ff @(posedge clk_i) begin
    word8_q <= word8;
    set8_q  <= stage_q[UPDATE].set;
  end

  // The word of stage 7 is selected in stage 6 and registered: the write
  // stage's word when the slot ahead touches the same set, else the newest
  // older copy, else the word read. The select fans out to every bit of the
  // word, so it is kept out of the loop through stage 7.
  always_ff @(posedge clk_i) begin
    if (same_prev_q[UPDATE-1]) begin
      in_word_q <= word8;
    end else if (copy_valid[UPDATE-1]) begin
      in_word_q <= copy_word[UPDATE-1];
    end else begin
      in_word_q <= derived6;
    end
  end

  // checks
  logic shared8;

  always_comb begin
    logic [PAT_WAYS-1:0] held;
    shared8 = 1'b0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      held[w] = word8_q.view.way[w].episode[0].open || word8_q.view.way[w].episode[1].open;
    end
    for (int i = 0; i < PAT_WAYS; i++) begin
      for (int j = i + 1; j < PAT_WAYS; j++) begin
        shared8 = shared8 || (held[i] && held[j] &&
                              (word8_q.data[i].participant == word8_q.data[j].participant) &&
                              (word8_q.data[i].symbol == word8_q.data[j].symbol));
      end
    end
  end

  `VQ_ASSERT_KNOWN(a_pairs_req_known, clk_i, rst_ni, {req_i, write_q, eviction_o})
  `VQ_ASSERT_NEVER(a_pairs_req_in_init, clk_i, rst_ni, init_i && (req_i || (|req_q) || write_q))
  `VQ_ASSERT(a_pairs_one_own, clk_i, rst_ni, req_q[UPDATE] |-> $onehot0(own))
  `VQ_ASSERT(a_pairs_one_taken, clk_i, rst_ni, (req_q[UPDATE] && ev.opening) |-> $onehot(take))
  `VQ_ASSERT_NEVER(a_pairs_one_pair_per_set, clk_i, rst_ni, req8_q && shared8)
  `VQ_ASSERT(a_pairs_copy_before_link, clk_i, rst_ni,
             (req_q[UPDATE] && link) |-> (req8_q && (set8_q == stage_q[UPDATE].set)))
  `VQ_ASSERT_NEVER(a_pairs_closed_counted, clk_i, rst_ni,
                   (access8.action == ACT_COUNT) && !access8.open)

endmodule
