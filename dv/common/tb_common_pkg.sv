// Testbench helpers
package tb_common_pkg;

  // Random value of any width, filled 32 bits at a time
  class random_word #(
      parameter int unsigned WIDTH = 32
  );
    static function logic [WIDTH-1:0] draw();
      logic [WIDTH-1:0] word;
      word = '0;
      for (int unsigned offset = 0; offset < WIDTH; offset += 32) begin
        word = (word << 32) | WIDTH'($urandom());
      end
      return word;
    endfunction
  endclass

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

endpackage
