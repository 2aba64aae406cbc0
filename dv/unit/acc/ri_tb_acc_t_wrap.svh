// t_wrap: long runs into one entry with every slot at the largest positive product
// (-128 x -128) for rows 0 and 2 and the largest negative one (-128 x 127) for rows 1 and
// 3, row by row in turn, mostly back to back with occasional gaps and random groups, until
// every row's sum has wrapped past the INT32 range; then drain.
class ri_tb_acc_t_wrap extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "wrap");
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned r;
    n = 32'h8000_0000 / (S * 16256) + 64;
    wait_free(0);
    for (int unsigned i = 0; i < 4 * n; i++) begin
      r = i % 4;
      send_const(0, 3, r, (r % 2 == 0) ? 32'sd16384 : -32'sd16256);
      if (i % 193 == 0) idle_cycles(i % 7);
      if (i % 211 == 0) send(0, 3);
    end
    // sums of 4-byte products with n > 2^31 / (S * 16256): rows 0 and 2 positive and wrapped
    // to negative values, rows 1 and 3 negative and wrapped to positive values
    require(model.data[0][3][0][0][31] == 1'b1 && model.data[0][3][1][0][31] == 1'b0,
            "INT32 wrap of the row sums");
    send(0, 0, 1'b1, 1'b1);
    settle();
  endtask
endclass
