// Job entering a lane's suite core

interface mcx_core_job_if;

  logic                    valid;
  logic                    ready;
  logic                    encrypt;
  logic [            95:0] nonce;
  mcx_pkg::block_t         aad;
  logic [             4:0] aad_bytes;
  mcx_pkg::pkt_len_t       text_bytes;
  logic [           255:0] key;

  modport source(
      output valid,
      output encrypt,
      output nonce,
      output aad,
      output aad_bytes,
      output text_bytes,
      output key,
      input ready
  );

  modport sink(
      input valid,
      input encrypt,
      input nonce,
      input aad,
      input aad_bytes,
      input text_bytes,
      input key,
      output ready
  );

  modport monitor(
      input valid,
      input encrypt,
      input nonce,
      input aad,
      input aad_bytes,
      input text_bytes,
      input key,
      input ready
  );

endinterface
