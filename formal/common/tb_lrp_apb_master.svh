// Random source and APB master of the configuration testbenches, which declare the signals.

function automatic int unsigned random_word();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 7);
  rng_state = rng_state ^ (rng_state << 17);
  return rng_state[47:16];
endfunction

function automatic int unsigned below(int unsigned limit);
  return random_word() % limit;
endfunction

// APB MASTER
// Signals change one time unit after the rising edge, and PREADY is sampled at the falling edge.
task automatic apb(input int unsigned address, input bit write, input int unsigned data,
                   input logic [3:0] strobe);
  #1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = ApbAddrWidth'(address);
  pwdata = write ? data : random_word();
  pstrb = write ? strobe : 4'h0;
  @(posedge clk);
  #1;
  penable = 1'b1;
  forever begin
    @(negedge clk);
    if (pready) break;
    @(posedge clk);
  end
  @(posedge clk);
  #1;
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic write_word(input word_addr_t word, input int unsigned data);
  apb(32'({word, 2'b00}), 1'b1, data, FullStrobe);
endtask

task automatic write_profile(input word_addr_t base);
  for (int unsigned index = 0; index < ProfileWords; index++) begin
    write_word(base + word_addr_t'(index), good_word(profile_index_t'(index)));
  end
endtask
