// Tenant isolation checker store
package mcx_isolation_chk_pkg;
  import mcx_pkg::*;

  typedef struct {
    tenant_t                     packet_tenant;
    tenant_t                     ctx_tenant;
    logic                        ctx_valid;
    block_t [AES_ROUND_KEYS-1:0] round_keys;
    block_t [H_POWERS-1:0]       h_powers;
  } read_t;

  // Context read at dispatch for each packet in flight, by its head page
  read_t reads[page_t];

endpackage
