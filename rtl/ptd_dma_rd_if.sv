// =============================================================================
// ptd_dma_rd_if.sv : DMA read client port
// =============================================================================

// A request moves len bytes from addr. Data returns as a packed byte stream,
// byte i of the transfer in byte lane i mod 32 of beat i / 32. The last beat
// carries bytes (1 to 32 valid low lanes) and last. A failed transfer gives
// the whole beats that lie before the failing memory beat, then one beat
// with last and err set and no valid bytes. A client can present its next
// request while earlier ones are in flight, and data returns in request order.
interface ptd_dma_rd_if;
  import ptd_pkg::*;

  // request
  logic                    req_valid;
  logic                    req_ready;
  addr_t                   req_addr;
  dma_len_t                req_len;

  // data
  logic                    data_valid;
  logic                    data_ready;
  beat_t                   data;
  logic     [BEAT_OFS_W:0] data_bytes;
  logic                    data_last;
  logic                    data_err;
  logic     [         1:0] data_resp;

  modport client(
      output req_valid,
      output req_addr,
      output req_len,
      input req_ready,
      input data_valid,
      input data,
      input data_bytes,
      input data_last,
      input data_err,
      input data_resp,
      output data_ready
  );
  modport dma(
      input req_valid,
      input req_addr,
      input req_len,
      output req_ready,
      output data_valid,
      output data,
      output data_bytes,
      output data_last,
      output data_err,
      output data_resp,
      input data_ready
  );
  modport mon(
      input req_valid,
      input req_addr,
      input req_len,
      input req_ready,
      input data_valid,
      input data,
      input data_bytes,
      input data_last,
      input data_err,
      input data_resp,
      input data_ready
  );
endinterface
