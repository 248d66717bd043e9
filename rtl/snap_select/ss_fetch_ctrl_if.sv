// Take control to salvo fetch: acceptance and start of a fetch, and its result.
interface ss_fetch_ctrl_if;
  logic accept;  // combinational: this clock accepts a fetch; sample salvo_addr
  logic start;  // registered: begin the accepted fetch now
  logic done;  // registered: the fetch has ended (drives fetch_done)
  logic err;  // registered, with done: the salvo was rejected (drives salvo_err)

  modport ctrl(output accept, output start, input done, input err);
  modport fetch(input accept, input start, output done, output err);
endinterface
