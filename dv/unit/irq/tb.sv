// nd_irq with a model of the MSI-X table, the host write channel and the
// mask inputs: masks, pending bits, coalescing, errors and latency

module tb;

  parameter int NUM_IOQ = 7;
  parameter int NUM_TAGS = 64;
  parameter int NUM_RD = 4;
  parameter int PRESCALE = 200;
  parameter int NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic ctl_clear;
  logic cq_irq_valid;
  logic [VEC_W-1:0] cq_irq_vec;
  logic irq_tbl_rd_valid;
  logic [VEC_W-1:0] irq_tbl_rd_vec;
  logic [ADDR_W-1:0] regs_tbl_rd_addr;
  logic [31:0] regs_tbl_rd_data;
  logic [FUNC_W-1:0] regs_tbl_rd_func;
  logic [NUM_Q-1:0] regs_msix_mask;
  logic [NUM_Q-1:0] regs_vec_clear;
  logic [NUM_Q-1:0] irq_pba;
  logic pcie_msix_enable;
  logic pcie_msix_func_mask;
  // nd_regs folds the function term of the owner into the vector mask, and
  // here every vector belongs to the function whose bits these are
  logic [NUM_Q-1:0] dut_msix_mask;
  assign dut_msix_mask = regs_msix_mask | {NUM_Q{pcie_msix_func_mask || !pcie_msix_enable}};
  logic regs_coal_wr_valid;
  logic [VEC_W-1:0] regs_coal_vec;
  logic [7:0] regs_coal_thr;
  logic [7:0] regs_coal_time;
  logic regs_coal_cd;
  logic irq_awvalid;
  logic irq_awready;
  logic [ADDR_W-1:0] irq_awaddr;
  logic [AXI_LEN_W-1:0] irq_awlen;
  logic [AXI_USER_W-1:0] irq_awuser;
  logic [SLACK_W-1:0] irq_aw_slack;
  logic irq_wvalid;
  logic irq_wready;
  logic [DATA_W-1:0] irq_wdata;
  logic [STRB_W-1:0] irq_wstrb;
  logic irq_wlast;
  logic irq_bvalid;
  logic [1:0] irq_bresp;
  logic irq_cfs_set;
  logic [FUNC_W-1:0] irq_cfs_func;
  logic irq_ev_valid;
  logic [EV_W-1:0] irq_ev_data;
  logic irq_idle;
  logic [NUM_FUNC-1:0] irq_func_busy;

  nd_irq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .PRESCALE(PRESCALE),
      .NUM_VF  (NUM_VF)
  ) u_dut (
      .*,
      .regs_msix_mask(dut_msix_mask)
  );

  // owner of every vector, given with the table answer
  logic [FUNC_W-1:0] tbl_func[NUM_Q];
  int exp_err_func[$];

  int cycle;
  int errors;

  // MSI-X table
  logic [ADDR_W-1:0] tbl_addr[NUM_Q];
  logic [31:0] tbl_data[NUM_Q];

  // model: a vector owes a message from its fire until its table read, or
  // until its queued message leaves when the fire may have merged into it
  logic owed[NUM_Q];
  logic merge_maybe[NUM_Q];
  int last_take[NUM_Q];
  logic exact;  // fires are known to the model (no coalescing)
  int reads[NUM_Q];
  int read_cycle[NUM_Q][$];
  int events[NUM_Q];
  int msgs[NUM_Q];

  // host write channel
  logic [ADDR_W-1:0] aw_q[$];
  int aw_at[$];
  logic [DATA_W-1:0] w_data_q[$];
  logic [STRB_W-1:0] w_strb_q[$];
  int b_vec_q[$];
  int b_due_q[$];
  logic b_err_q[$];
  int b_vec;
  logic b_err;
  int exp_err_vec[$];
  int exp_err_due[$];
  int aw_pct;
  int w_pct;
  int b_lat_max;
  int err_pct;
  int last_read_cycle;
  int last_aw[NUM_Q];
  int last_event_cycle;

  // messages between table read and write, in read order
  int rd_vec_q[$];
  int rd_at_q[$];
  logic [31:0] rd_word_q[$];
  // a read whose vector has not been masked since, so its message cannot
  // have been dropped
  logic rd_live_q[$];
  // a read whose address has been taken, the oldest of its vector first
  logic rd_taken_q[$];
  // functions with such a message, or one waiting for its B response, that
  // was already there in the cycle before
  logic [NUM_FUNC-1:0] work_d1;
  int busy_checks;
  int answers_dropped = 0;
  int busy_two = 0;
  always @(posedge clk) begin
    if (u_dut.irq_rd_pend && u_dut.irq_msg_drop && !u_dut.irq_msg_valid) answers_dropped++;
    if ($countones(irq_func_busy) >= 2) busy_two++;
  end
  logic [31:0] last_word[NUM_Q];
  logic aw_alternate;

  // events still waiting for a message address taken in their cycle or
  // later, by the cycle of the CQE event at the port
  int wait_event[NUM_Q][$];

  // Traffic class of the events in flight, as the interface bounds it, in
  // cycles at the port of nd_irq (two less than from the CQE response to the
  // host port). The class starts again once every event is answered and
  // none came for 4 cycles.
  logic classify;
  int class_count;
  int class_min_gap;
  int class_last;
  logic class_vectors[int];
  int class_worst[3];
  int class_checked;

  // nd_irq registers a CQE event before acting on it, so the model takes the
  // event a cycle after it is seen at the port
  logic event_valid_d;
  int event_vec_d;
  int worst_wait;
  int worst_wait_vec;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic logic [NUM_Q-1:0] owed_vec();
    for (int v = 0; v < NUM_Q; v++) owed_vec[v] = owed[v];
  endfunction

  function automatic logic masked(int v);
    return regs_msix_mask[v] || pcie_msix_func_mask || !pcie_msix_enable;
  endfunction

  function automatic logic any_waiting();
    for (int v = 0; v < NUM_Q; v++) if (wait_event[v].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // 0 idle, 1 paced, 2 burst
  function automatic int class_kind();
    if (class_count <= 1) return 0;
    if (class_min_gap >= 2) return 1;
    return 2;
  endfunction

  function automatic int class_bound();
    int kind;
    kind = class_kind();
    return kind == 0 ? 2 : kind == 1 ? 4 : 2 * class_vectors.num() + 7;
  endfunction

  function automatic void class_event(int at, int v);
    if (!any_waiting() && class_last + 4 <= at) begin
      class_count   = 0;
      class_min_gap = 1 << 30;
      class_vectors.delete();
    end
    if (class_count > 0 && at - class_last < class_min_gap) class_min_gap = at - class_last;
    class_count++;
    class_last = at;
    class_vectors[v] = 1'b1;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Every read returns a fresh message word, so a written message names its
  // read. Reads ahead of it that never reached AW were dropped under a mask,
  // and their vector is owed a message again unless it was read since.
  task automatic drop_front();
    int v;
    v = rd_vec_q.pop_front();
    if (exact && read_cycle[v][$] <= rd_at_q[0]) owed[v] = 1'b1;
    void'(rd_at_q.pop_front());
    void'(rd_word_q.pop_front());
    void'(rd_live_q.pop_front());
    void'(rd_taken_q.pop_front());
    reads[v]--;
  endtask

  // reads of the vector not yet matched to a written message
  function automatic int outstanding(int v);
    outstanding = 0;
    foreach (rd_vec_q[i]) if (rd_vec_q[i] == v) outstanding++;
  endfunction

  // reads of the vector whose address has not been taken, either never
  // masked since (live) or perhaps dropped
  function automatic void untaken(int v, output logic live, output logic maybe);
    live  = 1'b0;
    maybe = 1'b0;
    foreach (rd_vec_q[i]) begin
      if (rd_vec_q[i] == v && !rd_taken_q[i]) begin
        if (rd_live_q[i]) live = 1'b1;
        else maybe = 1'b1;
      end
    end
  endfunction

  // The write multiplexer may hold a message back for as many cycles as its
  // slack allows. With aw_yield it always does, so every message waits as
  // long as its slack lets it, and each must still meet its class bound.
  logic aw_yield;
  int   yields;

  always @(posedge clk) begin
    if (rst_n && irq_awvalid && !irq_awready && irq_aw_slack != 0) yields++;
  end

  // observation at the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      event_valid_d <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      if (exact) begin
        for (int v = 0; v < NUM_Q; v++) begin
          if (irq_pba[v] && !owed[v] && masked(v) && outstanding(v) > 0) continue;
          // a merged fire leaves the vector pending only once its message is dropped
          if (!irq_pba[v] && owed[v] && merge_maybe[v] && masked(v)) begin
            logic live;
            logic maybe;
            untaken(v, live, maybe);
            if (live || maybe) continue;
          end
          if (irq_pba[v] !== (owed[v] && masked(v)))
            fail($sformatf(
                 "vector %0d: pending bit %0b, expected %0b", v, irq_pba[v], owed[v] && masked(v)));
        end
      end

      // A fire of an unmasked vector merges into a message of the vector
      // that is still queued, or whose address left in the cycle of the event
      // at the port. A message read and never masked since must still be
      // queued. One masked since may have been dropped, so the fire may merge
      // or not.
      if (event_valid_d) begin
        int v;
        v = event_vec_d;
        if (classify) class_event(cycle - 1, v);
        if (exact) begin
          logic live;
          logic maybe;
          untaken(v, live, maybe);
          if (masked(v) || !(live || last_take[v] == cycle - 1)) begin
            owed[v] = 1'b1;
            merge_maybe[v] = merge_maybe[v] || (maybe && !masked(v));
          end
        end
        events[v]++;
        wait_event[v].push_back(cycle - 1);
        last_event_cycle = cycle;
      end
      event_valid_d <= cq_irq_valid && !ctl_clear;
      event_vec_d   <= int'(cq_irq_vec);

      // table port
      if (irq_tbl_rd_valid) begin
        int v;
        v = int'(irq_tbl_rd_vec);
        if (v >= NUM_Q) fail($sformatf("table read of vector %0d", v));
        else begin
          if (masked(v)) fail($sformatf("table read of masked vector %0d", v));
          if (exact && !owed[v] && outstanding(v) == 0)
            fail($sformatf("message for vector %0d without a fire", v));
          if (reads[v] - outstanding(v) >= events[v])
            fail($sformatf("vector %0d: more messages than CQEs", v));
          owed[v] = 1'b0;
          merge_maybe[v] = 1'b0;
          reads[v]++;
          read_cycle[v].push_back(cycle);
          rd_vec_q.push_back(v);
          rd_at_q.push_back(cycle);
          rd_word_q.push_back(tbl_data[v]);
          rd_live_q.push_back(1'b1);
          rd_taken_q.push_back(1'b0);
          last_read_cycle = cycle;
        end
        regs_tbl_rd_addr <= tbl_addr[v];
        regs_tbl_rd_data <= tbl_data[v];
        regs_tbl_rd_func <= (v < NUM_Q) ? tbl_func[v] : FUNC_W'($urandom);
        if (v < NUM_Q) tbl_data[v] = $urandom;
      end else begin
        regs_tbl_rd_addr <= {$urandom, $urandom};
        regs_tbl_rd_data <= $urandom;
        regs_tbl_rd_func <= FUNC_W'($urandom);
      end

      // message writes
      if (irq_awvalid && irq_awready) begin
        int v;
        aw_q.push_back(irq_awaddr);
        aw_at.push_back(cycle);
        if (irq_awlen != 0) fail("MSI-X write with more than one beat");
        v = -1;
        for (int i = 0; i < NUM_Q; i++) if (tbl_addr[i] == irq_awaddr) v = i;
        if (v >= 0 && masked(v)) fail($sformatf("MSI-X address of vector %0d while masked", v));
        if (v >= 0 && irq_awuser !== tbl_func[v])
          fail($sformatf(
               "vector %0d: message carries function %0d, owner %0d", v, irq_awuser, tbl_func[v]));
        if (v >= 0) begin
          int first;
          first = -1;
          foreach (rd_vec_q[i]) if (first < 0 && rd_vec_q[i] == v && !rd_taken_q[i]) first = i;
          if (first >= 0) rd_taken_q[first] = 1'b1;
          last_take[v] = cycle;
          if (merge_maybe[v]) begin
            owed[v] = 1'b0;
            merge_maybe[v] = 1'b0;
          end
        end
      end
      if (irq_wvalid && irq_wready) begin
        w_data_q.push_back(irq_wdata);
        w_strb_q.push_back(irq_wstrb);
        if (!irq_wlast) fail("MSI-X beat without WLAST");
      end
      while (aw_q.size() > 0 && w_data_q.size() > 0) begin
        logic [ADDR_W-1:0] addr;
        logic [DATA_W-1:0] data;
        logic [STRB_W-1:0] strb;
        int v;
        int at;
        addr = aw_q.pop_front();
        at = aw_at.pop_front();
        data = w_data_q.pop_front();
        strb = w_strb_q.pop_front();
        v = -1;
        for (int i = 0; i < NUM_Q; i++) if (tbl_addr[i] == addr) v = i;
        if (v < 0) fail($sformatf("MSI-X write to %h, no table entry", addr));
        else begin
          int idx;
          int rd_at;
          logic [31:0] word;
          word = data[addr[4:2]*32+:32];
          idx  = -1;
          foreach (rd_vec_q[i]) begin
            if (idx < 0 && rd_vec_q[i] == v && rd_word_q[i] === word) idx = i;
          end
          if (idx < 0) fail($sformatf("vector %0d: message data %h from no table read", v, word));
          else begin
            repeat (idx) drop_front();
            void'(rd_vec_q.pop_front());
            void'(rd_word_q.pop_front());
            void'(rd_live_q.pop_front());
            void'(rd_taken_q.pop_front());
            rd_at = rd_at_q.pop_front();
            while (wait_event[v].size() > 0 && wait_event[v][0] <= at) begin
              int wait_cycles;
              int event_at;
              event_at = wait_event[v].pop_front();
              wait_cycles = at - event_at;
              if (wait_cycles > worst_wait) begin
                worst_wait = wait_cycles;
                worst_wait_vec = v;
              end
              if (classify) begin
                class_checked++;
                if (wait_cycles > class_worst[class_kind()])
                  class_worst[class_kind()] = wait_cycles;
                if (wait_cycles > class_bound())
                  fail($sformatf(
                       "vector %0d: event at %0d answered at %0d, bound %0d (%0d events of %0d vectors)",
                       v,
                       event_at,
                       at,
                       class_bound(),
                       class_count,
                       class_vectors.num()
                       ));
              end
            end
          end
          msgs[v]++;
          last_aw[v]   = at;
          last_word[v] = word;
          if (msgs[v] > reads[v]) fail($sformatf("vector %0d: write without a table read", v));
          if (strb !== (32'hF << (addr[4:2] * 4)))
            fail($sformatf("vector %0d: strobes %h for address %h", v, strb, addr));
          b_vec_q.push_back(v);
          b_due_q.push_back(cycle + $urandom_range(b_lat_max, 1));
          b_err_q.push_back(chance(err_pct));
        end
      end

      if (irq_bvalid && b_err) begin
        exp_err_vec.push_back(b_vec);
        exp_err_func.push_back(int'(tbl_func[b_vec]));
        exp_err_due.push_back(cycle + 1);
      end
      if (exp_err_due.size() > 0 && exp_err_due[0] == cycle) begin
        int v;
        int f;
        v = exp_err_vec.pop_front();
        f = exp_err_func.pop_front();
        void'(exp_err_due.pop_front());
        if (!irq_cfs_set || !irq_ev_valid || irq_ev_data[EV_CODE_LSB+:EV_CODE_W] != EV_MSIX_WR_ERR ||
            int'(irq_ev_data[VEC_W-1:0]) != v || int'(irq_cfs_func) != f ||
            int'(irq_ev_data[EV_FUNC_LSB+:FUNC_W]) != f)
          fail($sformatf("expected CFS and an event for the failed message of vector %0d", v));
      end else if (irq_cfs_set || irq_ev_valid) fail("CFS or event without a failed message");

      // A function with a message from its table read to its B response is
      // busy from the second cycle after the read. A message that has left
      // the read queue waits for its B response, and it was read at least a
      // cycle before.
      begin
        logic [NUM_FUNC-1:0] work;
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (work_d1[f]) begin
            busy_checks++;
            if (!irq_func_busy[f]) fail($sformatf("function %0d has a message but is not busy", f));
          end
        end
        work = '0;
        foreach (rd_vec_q[i]) begin
          if (masked(rd_vec_q[i])) rd_live_q[i] = 1'b0;
          if (rd_live_q[i] && rd_at_q[i] < cycle && int'(tbl_func[rd_vec_q[i]]) < NUM_FUNC)
            work[tbl_func[rd_vec_q[i]]] = 1'b1;
        end
        foreach (b_vec_q[i]) begin
          if (int'(tbl_func[b_vec_q[i]]) < NUM_FUNC) work[tbl_func[b_vec_q[i]]] = 1'b1;
        end
        work_d1 = work;
      end
    end
  end

  // channel ready and responses between edges
  always @(negedge clk) begin
    if (rst_n) begin
      irq_awready = aw_yield ? (irq_aw_slack == 0) : aw_alternate ? cycle[0] : chance(aw_pct);
      irq_wready  = chance(w_pct);
      irq_bvalid  = 1'b0;
      irq_bresp   = AXI_RESP_OKAY;
      if (b_vec_q.size() > 0 && b_due_q[0] <= cycle) begin
        b_vec = b_vec_q.pop_front();
        void'(b_due_q.pop_front());
        b_err = b_err_q.pop_front();
        irq_bvalid = 1'b1;
        irq_bresp = b_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  task automatic cqe(int v);
    @(negedge clk);
    cq_irq_valid = 1'b1;
    cq_irq_vec   = VEC_W'(v);
    @(negedge clk);
    cq_irq_valid = 1'b0;
    cq_irq_vec   = VEC_W'($urandom);
  endtask

  task automatic coal(int v, int thr, int time_units, bit disable_coal);
    @(negedge clk);
    regs_coal_wr_valid = 1'b1;
    regs_coal_vec = VEC_W'(v);
    regs_coal_thr = 8'(thr);
    regs_coal_time = 8'(time_units);
    regs_coal_cd = disable_coal;
    @(negedge clk);
    regs_coal_wr_valid = 1'b0;
  endtask

  task automatic setup();
    rst_n = 1'b0;
    ctl_clear = 1'b0;
    cq_irq_valid = 1'b0;
    cq_irq_vec = '0;
    regs_msix_mask = '0;
    regs_vec_clear = '0;
    pcie_msix_enable = 1'b1;
    pcie_msix_func_mask = 1'b0;
    for (int v = 0; v < NUM_Q; v++)
      tbl_func[v] = (v == 0) ? FUNC_PF : FUNC_W'($urandom_range(NUM_VF, 0));
    exp_err_func.delete();
    regs_coal_wr_valid = 1'b0;
    regs_coal_vec = '0;
    regs_coal_thr = '0;
    regs_coal_time = '0;
    regs_coal_cd = 1'b0;
    irq_awready = 1'b0;
    irq_wready = 1'b0;
    irq_bvalid = 1'b0;
    irq_bresp = AXI_RESP_OKAY;
    aw_q.delete();
    aw_at.delete();
    w_data_q.delete();
    w_strb_q.delete();
    b_vec_q.delete();
    b_due_q.delete();
    b_err_q.delete();
    rd_vec_q.delete();
    rd_at_q.delete();
    rd_word_q.delete();
    rd_live_q.delete();
    rd_taken_q.delete();
    work_d1 = '0;
    aw_alternate = 1'b0;
    aw_yield = 1'b0;
    classify = 1'b0;
    class_count = 0;
    class_min_gap = 1 << 30;
    class_last = -100;
    class_vectors.delete();
    class_worst = '{0, 0, 0};
    class_checked = 0;
    worst_wait = 0;
    worst_wait_vec = -1;
    exp_err_vec.delete();
    exp_err_due.delete();
    aw_pct = 100;
    w_pct = 100;
    b_lat_max = 1;
    err_pct = 0;
    exact = 1'b1;
    for (int v = 0; v < NUM_Q; v++) begin
      tbl_addr[v] = {32'hFEE0_0000 + 32'(v), 32'h0000_1000} + 64'(v * 12);
      tbl_addr[v][1:0] = 2'b00;
      tbl_data[v] = $urandom;
      owed[v] = 1'b0;
      merge_maybe[v] = 1'b0;
      last_take[v] = -100;
      reads[v] = 0;
      events[v] = 0;
      msgs[v] = 0;
      read_cycle[v].delete();
      wait_event[v].delete();
    end
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Back-pressure ends first: a message queue of 16 beats at a W acceptance
  // of 20% and a B latency of 40 cycles outlasts a fixed 120-cycle wait.
  task automatic settle(string name);
    aw_pct = 100;
    w_pct  = 100;
    repeat (120 + b_lat_max) @(posedge clk);
    while (rd_vec_q.size() != 0) drop_front();
    if (!irq_idle || irq_func_busy != 0) fail($sformatf("%s: not idle", name));
    for (int v = 0; v < NUM_Q; v++) begin
      if (msgs[v] != reads[v])
        fail($sformatf("%s: vector %0d read %0d, wrote %0d", name, v, reads[v], msgs[v]));
      if (exact && wait_event[v].size() != 0)
        fail($sformatf(
             "%s: vector %0d has %0d CQEs with no message after them", name, v, wait_event[v].size()
             ));
    end
  endtask

  // unmasked, no coalescing: table read a cycle after the CQE, AW a cycle
  // after the read
  task automatic phase_latency();
    int start;
    setup();
    for (int v = 0; v < NUM_Q; v++) begin
      @(negedge clk);
      start = cycle;
      cqe(v);
      repeat (6) @(posedge clk);
      if (read_cycle[v].size() != 1 || read_cycle[v][0] != start + 2)
        fail($sformatf("vector %0d: table read not in the cycle after the CQE", v));
      else if (last_aw[v] - read_cycle[v][0] > 1)
        fail($sformatf(
             "vector %0d: AW %0d cycles after the table read", v, last_aw[v] - read_cycle[v][0]));
    end
    settle("latency");
    $display("latency: CQE event to table read 1 cycle, to AW 2 cycles");
  endtask

  // CQE events one per cycle while the W channel is stalled: every event
  // still reads the table in the next cycle and sends AW a cycle after that
  task automatic phase_w_stall();
    int event_vec[12];
    int event_at[12];
    int seen[NUM_Q];
    setup();
    w_pct = 0;
    foreach (event_vec[i]) begin
      @(negedge clk);
      event_vec[i] = (i * 5 + 1) % NUM_Q;
      event_at[i]  = cycle;
      cq_irq_valid = 1'b1;
      cq_irq_vec   = VEC_W'(event_vec[i]);
    end
    @(negedge clk);
    cq_irq_valid = 1'b0;
    repeat (10) @(posedge clk);
    if (aw_q.size() != 12) fail($sformatf("w stall: %0d of 12 MSI-X AWs without W", aw_q.size()));
    w_pct = 100;
    repeat (20) @(posedge clk);
    foreach (seen[v]) seen[v] = 0;
    foreach (event_vec[i]) begin
      int v;
      v = event_vec[i];
      if (read_cycle[v].size() <= seen[v] || read_cycle[v][seen[v]] != event_at[i] + 1)
        fail($sformatf("w stall: CQE %0d of vector %0d not read in the next cycle", i, v));
      seen[v]++;
    end
    foreach (seen[v]) begin
      if (read_cycle[v].size() != seen[v])
        fail($sformatf("w stall: vector %0d read %0d times", v, read_cycle[v].size()));
      else if (seen[v] != 0 && last_aw[v] - read_cycle[v][seen[v]-1] > 1)
        fail($sformatf(
             "w stall: vector %0d AW %0d cycles after the table read",
             v,
             last_aw[v] - read_cycle[v][seen[v]-1]
             ));
    end
    settle("w stall");
  endtask

  // vector mask, function mask and MSI-X enable
  task automatic phase_masks();
    setup();
    regs_msix_mask[2] = 1'b1;
    cqe(2);
    cqe(2);
    cqe(3);
    repeat (10) @(posedge clk);
    if (reads[2] != 0 || !irq_pba[2]) fail("masked vector 2 sent or no pending bit");
    regs_msix_mask[2] = 1'b0;
    repeat (10) @(posedge clk);
    if (reads[2] != 1 || irq_pba[2]) fail("unmasked vector 2: expected one message");
    pcie_msix_func_mask = 1'b1;
    for (int v = 0; v < NUM_Q; v++) cqe(v);
    repeat (10) @(posedge clk);
    if (irq_pba != {NUM_Q{1'b1}}) fail("function mask: every vector should be pending");
    pcie_msix_func_mask = 1'b0;
    pcie_msix_enable = 1'b0;
    repeat (10) @(posedge clk);
    if (irq_pba != {NUM_Q{1'b1}}) fail("MSI-X disabled: every vector should stay pending");
    pcie_msix_enable = 1'b1;
    repeat (NUM_Q + 10) @(posedge clk);
    if (irq_pba != 0) fail("pending bits left after the masks cleared");
    settle("masks");
  endtask

  // The host holds AW back, masks the vector after its table read and only
  // then lets AW go: the message must stay pending, and the unmask sends the
  // table entry as it is then.
  task automatic phase_mask_race(int kind);
    string name;
    logic [31:0] word;
    int v;
    setup();
    v = 1;
    name = kind == 0 ? "vector mask race" : kind == 1 ? "function mask race" : "enable race";
    aw_pct = 0;
    cqe(v);
    repeat (6) @(posedge clk);
    if (reads[v] != 1) fail($sformatf("%s: %0d table reads before the mask", name, reads[v]));
    @(negedge clk);
    if (kind == 0) regs_msix_mask[v] = 1'b1;
    else if (kind == 1) pcie_msix_func_mask = 1'b1;
    else pcie_msix_enable = 1'b0;
    repeat (20) @(posedge clk);
    aw_pct = 100;
    repeat (20) @(posedge clk);
    if (msgs[v] != 0) fail($sformatf("%s: message sent while masked", name));
    if (!irq_pba[v]) fail($sformatf("%s: pending bit not set", name));
    word = $urandom;
    tbl_data[v] = word;
    @(negedge clk);
    regs_msix_mask = '0;
    pcie_msix_func_mask = 1'b0;
    pcie_msix_enable = 1'b1;
    repeat (20) @(posedge clk);
    if (msgs[v] != 1 || irq_pba[v])
      fail($sformatf("%s: %0d messages after the unmask, pending %0b", name, msgs[v], irq_pba[v]));
    else if (last_word[v] !== word)
      fail($sformatf("%s: message data %h, table holds %h", name, last_word[v], word));
    settle(name);
  endtask

  task automatic vec_clear(int v);
    @(negedge clk);
    regs_vec_clear[v] = 1'b1;
    repeat (2) @(negedge clk);
    regs_vec_clear[v] = 1'b0;
  endtask

  // A vector that changes owner loses its pending bit, count and timer, and
  // its coalescing is turned off. A message of the vector that waits for AW
  // when the new mask arrives is dropped without leaving the vector pending,
  // whether the mask comes with the first cycle of the clear or the second.
  task automatic phase_vec_clear();
    int v;
    setup();
    exact = 1'b0;
    v = 2;
    coal(v, 0, 0, 1'b1);
    regs_msix_mask[v] = 1'b1;
    cqe(v);
    repeat (6) @(posedge clk);
    if (!irq_pba[v]) fail("vector clear: masked vector not pending before the clear");
    vec_clear(v);
    @(posedge clk);
    if (irq_pba[v]) fail("vector clear: pending bit left after the clear");
    @(negedge clk);
    regs_msix_mask[v] = 1'b0;
    repeat (20) @(posedge clk);
    if (reads[v] != 0) fail("vector clear: a cleared pending bit sent a message");

    coal(v, 3, 200, 1'b0);
    cqe(v);
    cqe(v);
    repeat (6) @(posedge clk);
    if (reads[v] != 0) fail("vector clear: coalescing vector fired below its threshold");
    vec_clear(v);
    cqe(v);
    repeat (6) @(posedge clk);
    if (reads[v] != 1) fail("vector clear: coalescing not turned off, no message for the CQE");
    settle("vector clear pending");

    for (int late = 0; late < 2; late++) begin
      setup();
      exact = 1'b0;
      v = 3;
      aw_pct = 0;
      cqe(v);
      repeat (6) @(posedge clk);
      if (reads[v] != 1) fail("vector clear: no table read before the clear");
      @(negedge clk);
      regs_vec_clear[v] = 1'b1;
      if (late == 0) regs_msix_mask[v] = 1'b1;
      @(negedge clk);
      regs_msix_mask[v] = 1'b1;
      @(negedge clk);
      regs_vec_clear[v] = 1'b0;
      repeat (4) @(posedge clk);
      if (irq_pba[v])
        fail($sformatf("vector clear: dropped message left pending (mask %0d)", late));
      aw_pct = 100;
      repeat (20) @(posedge clk);
      if (msgs[v] != 0) fail("vector clear: queued message sent under the new mask");
      @(negedge clk);
      regs_msix_mask[v] = 1'b0;
      repeat (20) @(posedge clk);
      if (reads[v] != 1 || msgs[v] != 0)
        fail($sformatf(
             "vector clear: %0d reads and %0d messages after the unmask", reads[v], msgs[v]));
      settle("vector clear queued");
    end

    // A message of the vector waits behind one of another vector, and a
    // second CQE of the vector merges into it. The new mask meets it only
    // after the clear has ended. A CQE of the new owner then needs a read of
    // its own.
    setup();
    exact = 1'b0;
    v = 3;
    aw_pct = 0;
    cqe(1);
    repeat (3) @(posedge clk);
    cqe(v);
    repeat (3) @(posedge clk);
    cqe(v);
    repeat (6) @(posedge clk);
    if (reads[1] != 1 || reads[v] != 1)
      fail($sformatf("vector clear: %0d and %0d reads queued, expected 1 and 1", reads[1], reads[v]
           ));
    @(negedge clk);
    regs_msix_mask[v] = 1'b1;
    vec_clear(v);
    repeat (4) @(posedge clk);
    aw_pct = 100;
    repeat (20) @(posedge clk);
    if (msgs[1] != 1) fail("vector clear: message of the other vector lost");
    if (msgs[v] != 0) fail("vector clear: old message sent under the new mask");
    if (irq_pba[v]) fail("vector clear: old message left the vector pending after the clear");
    @(negedge clk);
    regs_msix_mask[v] = 1'b0;
    repeat (20) @(posedge clk);
    if (reads[v] != 1 || msgs[v] != 0)
      fail($sformatf("vector clear: %0d reads and %0d messages after the unmask", reads[v], msgs[v]
           ));
    cqe(v);
    repeat (6) @(posedge clk);
    if (read_cycle[v].size() != 2 || msgs[v] != 1)
      fail($sformatf(
           "vector clear: CQE of the new owner gave %0d reads and %0d messages",
           read_cycle[v].size() - 1,
           msgs[v]
           ));
    settle("vector clear deep");
  endtask

  // CQE events over several vectors while the write mux gives nd_irq every
  // other address cycle. Each event must see a message of its vector read
  // after it within the bound. Events one per 2 cycles keep the idle 2 cycles
  // from event to address, and faster ones wait 2 cycles for each message
  // ahead (up to one per other vector plus the 4 in the message queue) and one
  // more for the event register, because a queued message gains nothing from
  // the fall-through of the empty queue.
  task automatic phase_burst(string name, int spacing, int count, int bound);
    int vectors;
    setup();
    aw_alternate = 1'b1;
    vectors = NUM_Q > 17 ? 16 : NUM_Q - 1;
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      cq_irq_valid = 1'b1;
      cq_irq_vec   = VEC_W'(1 + i % vectors);
      repeat (spacing - 1) begin
        @(negedge clk);
        cq_irq_valid = 1'b0;
      end
    end
    @(negedge clk);
    cq_irq_valid = 1'b0;
    settle(name);
    if (worst_wait > bound)
      fail($sformatf(
           "%s: vector %0d waited %0d cycles for its message, bound %0d",
           name,
           worst_wait_vec,
           worst_wait,
           bound
           ));
    $display("%s: worst CQE event to message address %0d cycles over %0d vectors", name,
             worst_wait, vectors);
  endtask

  // Short bursts of back-to-back CQE events on three vectors, each followed
  // soon after every event has its message by events one per two cycles,
  // while the write mux gives nd_irq every other address cycle. Once the
  // class starts again, the paced events must keep their own bound, whatever
  // the burst before them left queued.
  task automatic phase_burst_then_paced(int rounds);
    setup();
    aw_alternate = 1'b1;
    classify = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int burst;
      int paced;
      burst = $urandom_range(8, 3);
      paced = $urandom_range(8, 3);
      for (int i = 0; i < burst; i++) begin
        @(negedge clk);
        cq_irq_valid = 1'b1;
        cq_irq_vec   = VEC_W'(1 + $urandom_range(2));
      end
      @(negedge clk);
      cq_irq_valid = 1'b0;
      while (any_waiting()) @(negedge clk);
      repeat ($urandom_range(3)) @(negedge clk);
      for (int i = 0; i < paced; i++) begin
        cq_irq_valid = 1'b1;
        cq_irq_vec   = VEC_W'(1 + (i + round) % 3);
        @(negedge clk);
        cq_irq_valid = 1'b0;
        @(negedge clk);
      end
      repeat ($urandom_range(12)) @(negedge clk);
    end
    settle("burst then paced");
    if (class_checked == 0) fail("burst then paced: no event checked against its bound");
    $display(
        "burst then paced: worst CQE event to message address %0d idle, %0d paced, %0d burst (%0d events)",
        class_worst[0], class_worst[1], class_worst[2], class_checked);
  endtask

  // Events on distinct vectors at given gaps, with the write multiplexer
  // holding every message back as long as its slack allows. The wait of each
  // event, from the port to its message address, is returned in order.
  task automatic yield_events(int gaps[$], output int waits[$]);
    int at[$];
    waits.delete();
    for (int i = 0; i < gaps.size(); i++) begin
      repeat (gaps[i]) @(negedge clk);
      at.push_back(cycle);
      cq_irq_valid = 1'b1;
      cq_irq_vec   = VEC_W'(1 + i % (NUM_Q - 1));
      @(negedge clk);
      cq_irq_valid = 1'b0;
    end
    repeat (30) @(negedge clk);
    foreach (at[i]) waits.push_back(last_aw[1+i%(NUM_Q-1)] - at[i]);
  endtask

  // A lone event keeps the idle 2 cycles from the port to its address, and the
  // second of two events 2 cycles apart on other vectors takes its whole paced
  // bound of 4. Then random traffic, every event against its class bound.
  task automatic phase_yield(int rounds);
    int waits[$];
    setup();
    aw_yield = 1'b1;
    classify = 1'b1;
    yield_events('{0}, waits);
    if (waits[0] != 2)
      fail($sformatf("yield: lone event answered after %0d cycles, not 2", waits[0]));
    repeat (10) @(negedge clk);
    yield_events('{0, 1}, waits);
    if (waits[0] != 2 || waits[1] != 4)
      fail($sformatf(
           "yield: paced events answered after %0d and %0d cycles, not 2 and 4", waits[0], waits[1]
           ));
    repeat (10) @(negedge clk);
    for (int round = 0; round < rounds; round++) begin
      int count;
      int spacing;
      count   = $urandom_range(8, 1);
      spacing = $urandom_range(3, 1);
      for (int i = 0; i < count; i++) begin
        @(negedge clk);
        cq_irq_valid = 1'b1;
        cq_irq_vec   = VEC_W'(1 + $urandom_range(NUM_Q - 2));
        repeat (chance(
            30
        ) ? $urandom_range(
            3
        ) : spacing - 1) begin
          @(negedge clk);
          cq_irq_valid = 1'b0;
        end
      end
      @(negedge clk);
      cq_irq_valid = 1'b0;
      repeat ($urandom_range(12)) @(negedge clk);
    end
    settle("yield");
    if (class_checked == 0) fail("yield: no event checked against its bound");
    $display(
        "yield: worst CQE event to message address %0d idle, %0d paced, %0d burst (%0d events)",
        class_worst[0], class_worst[1], class_worst[2], class_checked);
  endtask

  // threshold, timer and the vector that is never coalesced
  task automatic phase_coalescing();
    int first;
    setup();
    exact  = 1'b0;
    aw_pct = 50;

    // threshold 4 (five CQEs), timer far away
    coal(3, 4, 255, 0);
    for (int i = 1; i <= 12; i++) begin
      cqe(3);
      repeat (3) @(posedge clk);
      if (reads[3] != i / 5) fail($sformatf("threshold: %0d messages after %0d CQEs", reads[3], i));
    end

    // the clear drops the two counted CQEs
    @(negedge clk);
    ctl_clear = 1'b1;
    @(negedge clk);
    ctl_clear = 1'b0;
    repeat (3 * PRESCALE) @(posedge clk);
    if (reads[3] != 2) fail("threshold: message after the clear");

    // timer of 3 ticks with a threshold never reached
    for (int ticks = 0; ticks <= 3; ticks++) begin
      int lo;
      int hi;
      int got;
      coal(4, 255, ticks, 0);
      first = cycle;
      cqe(4);
      cqe(4);
      got = reads[4];
      lo  = ticks > 1 ? (ticks - 1) * PRESCALE : 0;
      hi  = (ticks > 1 ? ticks : 1) * PRESCALE + NUM_Q + 8;
      repeat (hi + 4) @(posedge clk);
      if (reads[4] != got + 1) fail($sformatf("timer %0d: %0d messages", ticks, reads[4] - got));
      else if (read_cycle[4][$] - first < lo || read_cycle[4][$] - first > hi)
        fail($sformatf(
             "timer %0d: message %0d cycles after the first CQE", ticks, read_cycle[4][$] - first));
    end

    // threshold reached first stops the timer
    coal(5, 2, 2, 0);
    cqe(5);
    cqe(5);
    cqe(5);
    repeat (4 * PRESCALE) @(posedge clk);
    if (reads[5] != 1) fail($sformatf("threshold then timer: %0d messages", reads[5]));

    // vector 0 and a disabled vector fire on every CQE; the channel is kept
    // open so that no two fires of one vector merge while they wait
    aw_pct = 100;
    coal(0, 9, 9, 0);
    coal(6, 9, 9, 1);
    for (int i = 0; i < 4; i++) begin
      cqe(0);
      cqe(6);
    end
    repeat (20) @(posedge clk);
    if (reads[0] != 4 || reads[6] != 4) fail("vector 0 or a disabled vector was coalesced");
    settle("coalescing");
  endtask

  // One CQE right after each timer fire of the last vector, with a
  // threshold never reached. Sweeps come every PRESCALE cycles, so a time of
  // U units fires exactly U x PRESCALE cycles after the previous fire.
  task automatic phase_sweep_period();
    int ticks_list[2] = '{1, 3};
    int v;
    int got;
    int prev;
    setup();
    exact = 1'b0;
    v = NUM_Q - 1;
    foreach (ticks_list[k]) begin
      int ticks;
      ticks = ticks_list[k];
      coal(v, 255, ticks, 0);
      cqe(v);
      prev = -1;
      for (int fire = 0; fire < 5; fire++) begin
        got = reads[v];
        for (int i = 0; i < (ticks + 1) * PRESCALE + NUM_Q + 8; i++) begin
          @(posedge clk);
          if (reads[v] != got) break;
        end
        if (reads[v] != got + 1) begin
          fail($sformatf("sweep period, time %0d: %0d messages", ticks, reads[v] - got));
          break;
        end
        if (prev >= 0 && read_cycle[v][$] - prev != ticks * PRESCALE)
          fail($sformatf(
               "sweep period, time %0d: fires %0d cycles apart, expected %0d",
               ticks,
               read_cycle[v][$] - prev,
               ticks * PRESCALE
               ));
        prev = read_cycle[v][$];
        cqe(v);
      end
      repeat ((ticks + 1) * PRESCALE + NUM_Q) @(posedge clk);
    end
    settle("sweep period");
  endtask

  // random events and masks without coalescing, with back-pressure and SLVERR
  task automatic phase_random(int count);
    setup();
    aw_pct = $urandom_range(100, 20);
    w_pct = $urandom_range(100, 20);
    b_lat_max = $urandom_range(40, 1);
    err_pct = 5;
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      if (chance(40)) begin
        cq_irq_valid = 1'b1;
        cq_irq_vec   = VEC_W'($urandom_range(NUM_Q - 1));
      end else begin
        cq_irq_valid = 1'b0;
      end
      if (chance(3)) regs_msix_mask[$urandom_range(NUM_Q-1)] = 1'($urandom);
      if (chance(1)) pcie_msix_func_mask = chance(30);
      if (chance(1)) pcie_msix_enable = chance(85);
    end
    @(negedge clk);
    cq_irq_valid = 1'b0;
    regs_msix_mask = '0;
    pcie_msix_func_mask = 1'b0;
    pcie_msix_enable = 1'b1;
    // pending vectors drain one per cycle at most, slower under back-pressure
    for (int i = 0; i < 200 + 30 * NUM_Q; i++) begin
      @(posedge clk);
      if (!(|owed_vec())) break;
    end
    for (int v = 0; v < NUM_Q; v++) begin
      if (owed[v]) fail($sformatf("vector %0d: fire never sent", v));
    end
    settle("random");
  endtask

  // Vectors belong to functions 0 to 3 in turn. Under traffic on every
  // vector, nd_regs masks the vectors of a stopped function: first one, then
  // two more at once. Each stopped function's busy bit must fall once its
  // last message has its response, while the others keep sending.
  task automatic phase_func_stop();
    int stop_func[3] = '{1, 2, 3};
    int msgs_before;
    int msgs_after;
    setup();
    for (int v = 0; v < NUM_Q; v++) tbl_func[v] = FUNC_W'(v % 4);
    aw_pct = $urandom_range(100, 30);
    w_pct = $urandom_range(100, 30);
    b_lat_max = $urandom_range(30, 1);
    for (int step = 0; step < 3; step++) begin
      for (int i = 0; i < 300; i++) begin
        @(negedge clk);
        cq_irq_valid = chance(50);
        cq_irq_vec   = VEC_W'($urandom_range(NUM_Q - 1));
        if (i == 150) begin
          for (int v = 0; v < NUM_Q; v++) begin
            if (step == 0 && v % 4 == stop_func[0]) regs_msix_mask[v] = 1'b1;
            if (step == 1 && (v % 4 == stop_func[1] || v % 4 == stop_func[2]))
              regs_msix_mask[v] = 1'b1;
          end
        end
      end
      msgs_before = 0;
      for (int v = 0; v < NUM_Q; v++) if (v % 4 == 0) msgs_before += msgs[v];
      // the stopped functions go idle within the B latency and the queues
      for (int i = 0; i < 100 + b_lat_max * 20; i++) begin
        @(negedge clk);
        cq_irq_valid = chance(50);
        cq_irq_vec   = VEC_W'($urandom_range(NUM_Q - 1));
      end
      for (int k = 0; k <= step && k < 3; k++) begin
        int f;
        f = (k == 0) ? stop_func[0] : stop_func[k];
        if (step >= 1 || k == 0) begin
          if (irq_func_busy[f]) fail($sformatf("func stop: function %0d still busy", f));
        end
      end
      msgs_after = 0;
      for (int v = 0; v < NUM_Q; v++) if (v % 4 == 0) msgs_after += msgs[v];
      if (msgs_after == msgs_before) fail("func stop: the PF's messages stopped too");
    end
    @(negedge clk);
    cq_irq_valid   = 1'b0;
    regs_msix_mask = '0;
    for (int i = 0; i < 200 + 30 * NUM_Q; i++) begin
      @(posedge clk);
      if (!(|owed_vec())) break;
    end
    settle("func stop");
    $display("func stop: %0d busy checks", busy_checks);
  endtask

  initial begin
    errors = 0;
    busy_checks = 0;
    yields = 0;
    phase_latency();
    phase_w_stall();
    phase_masks();
    phase_coalescing();
    phase_sweep_period();
    phase_mask_race(0);
    phase_mask_race(1);
    phase_mask_race(2);
    phase_vec_clear();
    phase_burst("paced burst", 2, 64, 4);
    phase_burst("full burst", 1, 64, 2 * ((NUM_Q > 17 ? 16 : NUM_Q - 1) + 3) + 1);
    phase_burst_then_paced(60);
    phase_yield(200);
    phase_random(3000);
    phase_random(3000);
    if (NUM_VF >= 3 && NUM_Q >= 4) phase_func_stop();
    $display("busy: %0d function busy checks, %0d cycles with two busy, %0d answers dropped",
             busy_checks, busy_two, answers_dropped);
    if (busy_checks == 0) fail("no function busy check ran");
    $display("yield: %0d cycles given away by a message with slack", yields);
    if (yields == 0) fail("no message gave a cycle away");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
