// =============================================================================
// tdpd_caprd_if.sv : engine read port of the capture buffers
// =============================================================================

// Requests use valid/ready. Responses return in order with rsp_valid.
interface tdpd_caprd_if;
  import tdpd_pkg::*;

  logic                    req_valid;
  logic                    req_ready;
  cap_buf_e                req_buf;
  logic [CapWordWidth-1:0] req_word;
  logic                    rsp_valid;
  group_t                  rsp_data;

  modport reader(
      output req_valid,
      input  req_ready,
      output req_buf,
      output req_word,
      input  rsp_valid,
      input  rsp_data
  );

  modport cap(
      input  req_valid,
      output req_ready,
      input  req_buf,
      input  req_word,
      output rsp_valid,
      output rsp_data
  );
endinterface
