package tsh_unit_rand_pkg;

  // xorshift64*, so every simulator draws the same sequence from a seed
  function automatic logic [63:0] next_state(logic [63:0] state);
    logic [63:0] value;
    value = state;
    value ^= value >> 12;
    value ^= value << 25;
    value ^= value >> 27;
    return value;
  endfunction

  function automatic logic [63:0] draw(ref logic [63:0] state);
    state = next_state(state);
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic logic [511:0] draw_wide(ref logic [63:0] state);
    logic [511:0] value;
    for (int chunk = 0; chunk < 8; chunk++) begin
      value[chunk*64+:64] = draw(state);
    end
    return value;
  endfunction

endpackage
