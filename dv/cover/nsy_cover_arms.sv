module nsy_cover_arms;

  function automatic int clamp(input int value);
    if (value > 10) begin
      return 10;
    end else if (value < -10) begin
      return -10;
    end
    return value;
  endfunction

  function automatic int steps(input int value);
    int twice;
    twice = 2 * value;
    if (value == 0) return 0;
    if (value < 0) begin
      if (value < -5) return -5;
      return value;
    end
    if (twice > 40) return 20;
    return twice;
  endfunction

  function automatic int first_if(input int value);
    int result;
    if (value > 3) begin
      result = 3;
    end else begin
      result = value;
    end
    if (result == 2) return 7;
    return result;
  endfunction

  function automatic int pick(input int value);
    if (value < 0) begin
      return value < -15 ? -2 : -1;
    end else if (value > 25) begin
      return 2;
    end
    return 0;
  endfunction

  int sum;

  initial begin
    sum = 0;
    for (int value = -20; value <= 30; value++) begin
      sum += clamp(value) + steps(value) + first_if(value) + pick(value);
    end
    $display("sum %0d", sum);
    $finish;
  end

endmodule
