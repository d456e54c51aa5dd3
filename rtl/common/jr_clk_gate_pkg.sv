// Enabled-cycle counts of the clock gates, for the clock-enable report
package jr_clk_gate_pkg;
`ifndef SYNTHESIS
  class gate_count;
    string  name;
    longint cycles;

    function new(input string gate_name);
      name   = gate_name;
      cycles = 0;
    endfunction

    function void add_cycle();
      cycles++;
    endfunction
  endclass

  gate_count gates[$];

  function automatic gate_count add_gate(input string name);
    gate_count count;
    count = new(name);
    gates.push_back(count);
    return count;
  endfunction
`endif
endpackage
