// Source side of one credit channel
virtual class cs_credit_source #(
    type T = logic
);

  string name;
  virtual cs_dut_if vif;
  int unsigned depth;
  int unsigned credits;
  int unsigned throttle_pct;
  bit hold;
  longint unsigned sent;

  // A zero-slack source registers each credit pulse before it counts it, as
  // the interface's four-cycle loop assumes, so a credit returned late costs
  // it a transfer.
  bit zero_slack;
  bit credit_q;

  T items[$];
  longint unsigned at_cycle[$];

  function new(string name, virtual cs_dut_if vif, int unsigned depth);
    this.name = name;
    this.vif = vif;
    this.depth = depth;
    credits = 0;
    throttle_pct = 0;
    hold = 0;
    sent = 0;
    zero_slack = 0;
    credit_q = 0;
  endfunction

  pure virtual function void put_pins(bit valid, T item);

  function void reset();
    credits = 0;
    credit_q = 0;
    sent = 0;
    items.delete();
    at_cycle.delete();
  endfunction

  // An item with a cycle waits for it and then goes without throttling
  function void push(T item, longint unsigned cycle = 0);
    items.push_back(item);
    at_cycle.push_back(cycle);
  endfunction

  function bit idle();
    return items.size() == 0;
  endfunction

  // Posedge: the credit pulse of the cycle that just ended
  function void sample(bit init_done, bit credit);
    if (!init_done) begin
      if (credit) tb_error($sformatf("%s: credit pulse while init_done is low", name));
      credits = 0;
      credit_q = 0;
      return;
    end
    if (credit_q) credits++;
    credit_q = 0;
    if (zero_slack) credit_q = credit;
    else if (credit) credits++;
    if (credits + credit_q > depth)
      tb_error($sformatf("%s: %0d credits held, depth is %0d", name, credits, depth));
  endfunction

  // Negedge: present the next item or idle with junk on the data pins
  function void drive(longint unsigned cycle);
    T item;
    bit go;
    go = !hold && items.size() > 0 && credits > 0 && cycle >= at_cycle[0];
    if (go && at_cycle[0] == 0 && throttle_pct > 0) go = $urandom_range(99) >= throttle_pct;
    if (go) begin
      if (at_cycle[0] != 0 && cycle != at_cycle[0])
        tb_error($sformatf("%s: item for cycle %0d went in cycle %0d", name, at_cycle[0], cycle));
      item = items.pop_front();
      void'(at_cycle.pop_front());
      credits--;
      sent++;
    end else begin
      item = T'(junk_bits());
    end
    put_pins(go, item);
  endfunction

endclass
