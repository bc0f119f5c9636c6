// CRC primitive testbench
module tb_crc32;

  localparam string VectorFolder = "dv/tests/cases/lookup";
  localparam int unsigned RandomPerWidth = 1000;
  localparam int unsigned MinVectors = 2 * RandomPerWidth;

  logic [39:0] data_40;
  logic [63:0] data_64;
  logic [31:0] crc32_40;
  logic [31:0] crc32c_40;
  logic [31:0] crc32_64;
  logic [31:0] crc32c_64;

  mcx_crc32 #(
      .WIDTH(40),
      .POLY (32'hEDB8_8320)
  ) dut (
      .data(data_40),
      .crc (crc32_40)
  );

  mcx_crc32 #(
      .WIDTH(40),
      .POLY (32'h82F6_3B78)
  ) u_crc32c_40 (
      .data(data_40),
      .crc (crc32c_40)
  );

  mcx_crc32 #(
      .WIDTH(64),
      .POLY (32'hEDB8_8320)
  ) u_crc32_64 (
      .data(data_64),
      .crc (crc32_64)
  );

  mcx_crc32 #(
      .WIDTH(64),
      .POLY (32'h82F6_3B78)
  ) u_crc32c_64 (
      .data(data_64),
      .crc (crc32c_64)
  );

  int errors = 0;
  int vectors = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR: %s", message);
  endtask

  task automatic check(input int width, input logic [63:0] data, input logic [31:0] expect_crc32,
                       input logic [31:0] expect_crc32c);
    logic [31:0] got_crc32;
    logic [31:0] got_crc32c;
    if (width == 40) begin
      data_40 = data[39:0];
      #1;
      got_crc32  = crc32_40;
      got_crc32c = crc32c_40;
    end else if (width == 64) begin
      data_64 = data;
      #1;
      got_crc32  = crc32_64;
      got_crc32c = crc32c_64;
    end else begin
      fail($sformatf("vector of unknown width %0d", width));
      return;
    end
    if (got_crc32 !== expect_crc32) begin
      fail($sformatf(
           "CRC-32 of %0d-bit %h: got %h, zlib gives %h", width, data, got_crc32, expect_crc32));
    end
    if (got_crc32c !== expect_crc32c) begin
      fail($sformatf(
           "CRC-32C of %0d-bit %h: got %h, model gives %h", width, data, got_crc32c, expect_crc32c
           ));
    end
    vectors++;
  endtask

  initial begin
    int seed;
    string vector_file;
    int status;
    int file;
    int width;
    logic [63:0] data;
    logic [31:0] expect_crc32;
    logic [31:0] expect_crc32c;

    // Generate vectors with Python at test time
    seed = int'($urandom() & 32'h7fff_ffff);
    vector_file = $sformatf("%s/crc_vectors_%0d.txt", VectorFolder, seed);
    status = $system(
        $sformatf(
            "python3 dv/lookup/crc_vectors.py --seed %0d --count %0d --out %s",
            seed,
            RandomPerWidth,
            vector_file
        )
    );
    if (status != 0) begin
      fail($sformatf("vector generator exited with %0d", status));
    end

    // Compare every vector
    file = $fopen(vector_file, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", vector_file));
    end else begin
      while ($fscanf(
          file, "%d %h %h %h\n", width, data, expect_crc32, expect_crc32c
      ) == 4) begin
        check(width, data, expect_crc32, expect_crc32c);
        if (errors > 20) begin
          break;
        end
      end
      $fclose(file);
    end
    $display("crc: %0d vectors checked, %0d errors", vectors, errors);

    if (vectors < MinVectors) begin
      fail($sformatf("only %0d vectors read, at least %0d expected", vectors, MinVectors));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
