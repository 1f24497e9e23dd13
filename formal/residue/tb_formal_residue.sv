// Simulation of the residue harness: builds for random odd primes up to 61,
// each followed by a read-back of the first table words through the window port

module tb_formal_residue;
  import mrj_pkg::*;

  localparam int unsigned AddrW = $clog2(ResidueEntries / 16);
  localparam int unsigned MinBuilds = 12;
  localparam int unsigned BuildLimit = 1100;
  localparam int unsigned Watchdog = 100_000;
  localparam int unsigned Primes[17] = '{
      3,
      5,
      7,
      11,
      13,
      17,
      19,
      23,
      29,
      31,
      37,
      41,
      43,
      47,
      53,
      59,
      61
  };

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  logic                        weil_start = 1'b0;
  logic [ChipW-1:0]            weil_prime = 14'd3;
  logic                        abort = 1'b0;
  logic [      1:0]            stream_req = '0;
  logic [      1:0][AddrW-1:0] stream_addr = '0;
  logic                        window_req = 1'b0;
  logic [AddrW-1:0]            window_addr = '0;

  mrj_formal_residue u_harness (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weil_start_i (weil_start),
      .weil_prime_i (weil_prime),
      .abort_i      (abort),
      .stream_req_i (stream_req),
      .stream_addr_i(stream_addr),
      .window_req_i (window_req),
      .window_addr_i(window_addr)
  );

  // Direct table word: bit j of word w is 1 when 16w + j is b^2 mod p for some b
  function automatic logic [15:0] table_word(input int unsigned prime, input int unsigned word);
    logic [15:0] bits = '0;
    for (int unsigned base = 1; base < prime; base++) begin
      int unsigned residue = (base * base) % prime;
      if (residue / 16 == word) begin
        bits[residue%16] = 1'b1;
      end
    end
    return bits;
  endfunction

  // Read-back, two cycles after the grant
  logic        check_q   [3];
  logic [15:0] expected_q[3];
  logic [15:0] rdata;

  assign rdata = u_harness.rdata;

  always @(posedge clk_i) begin
    check_q[0]    <= u_harness.window_gnt;
    check_q[1]    <= check_q[0];
    expected_q[0] <= table_word(int'(weil_prime), int'(window_addr));
    expected_q[1] <= expected_q[0];
  end

  ReadBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q[1] |-> rdata == expected_q[1])
  else $fatal(1, "TEST FAILED: table word differs from the direct squares");

  BuildEnds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.build_start |=> ##[0:BuildLimit] (!u_harness.building))
  else $fatal(1, "TEST FAILED: build did not end");

  FinishedTable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.build_end |-> u_harness.table_valid &&
                   ((u_harness.shadow_q ^ u_harness.full_table) & u_harness.in_table) == '0)
  else $fatal(1, "TEST FAILED: finished table differs from the direct squares");

  // Builds, sometimes aborted, with stream reads in between
  int unsigned builds = 0;
  int unsigned cycles = 0;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (u_harness.build_end) begin
      builds <= builds + 1;
    end
  end

  task automatic build(input int unsigned prime, input bit cut);
    @(negedge clk_i);
    weil_prime = 14'(prime);
    weil_start = 1'b1;
    @(negedge clk_i);
    weil_start = 1'b0;
    if (cut) begin
      repeat ($urandom_range(1, 1050)) @(negedge clk_i);
      abort = 1'b1;
      @(negedge clk_i);
      abort = 1'b0;
    end
    while (u_harness.building) begin
      stream_req     = 2'($urandom);
      stream_addr[0] = AddrW'($urandom);
      stream_addr[1] = AddrW'($urandom);
      @(negedge clk_i);
    end
    stream_req = '0;
  endtask

  task automatic read_back();
    for (int unsigned word = 0; word < 4; word++) begin
      window_addr = AddrW'(word);
      window_req  = 1'b1;
      @(negedge clk_i);
      while (!u_harness.window_gnt) begin
        @(negedge clk_i);
      end
      window_req = 1'b0;
      repeat (3) @(negedge clk_i);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    fork
      begin
        while (builds < MinBuilds) begin
          build(Primes[$urandom_range(0, 16)], $urandom_range(0, 4) == 0);
          if (u_harness.table_valid) begin
            read_back();
          end
        end
      end
      begin
        wait (cycles >= Watchdog);
        $display("TEST FAILED: %0d builds in %0d cycles", builds, cycles);
        $fatal(1);
      end
    join_any
    $display("%0d builds", builds);
    $display("TEST PASSED");
    $finish;
  end

endmodule
