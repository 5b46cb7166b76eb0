// =============================================================================
// ptd_dma_wr_if.sv : DMA write client port
// =============================================================================

// A request moves len bytes to addr. Data is a packed byte stream laid out as
// on the read port, last beat flagged, and transfers send their data in
// request order. One response per transfer follows, in request order, after
// every write response of the transfer has returned. err is set when any was
// SLVERR or DECERR, and resp holds the first such code. A client that stops
// after a failed response (the completion writer) gets err with resp OKAY for
// each later transfer that never reached AW. The stop ends once the client
// holds no transfer and requests none.
interface ptd_dma_wr_if;
  import ptd_pkg::*;

  // request
  logic           req_valid;
  logic           req_ready;
  addr_t          req_addr;
  dma_len_t       req_len;

  // data
  logic           data_valid;
  logic           data_ready;
  beat_t          data;
  logic           data_last;

  // completion
  logic           rsp_valid;
  logic           rsp_ready;
  logic           rsp_err;
  logic     [1:0] rsp_resp;

  modport client(
      output req_valid,
      output req_addr,
      output req_len,
      input req_ready,
      output data_valid,
      output data,
      output data_last,
      input data_ready,
      input rsp_valid,
      input rsp_err,
      input rsp_resp,
      output rsp_ready
  );
  modport dma(
      input req_valid,
      input req_addr,
      input req_len,
      output req_ready,
      input data_valid,
      input data,
      input data_last,
      output data_ready,
      output rsp_valid,
      output rsp_err,
      output rsp_resp,
      input rsp_ready
  );
  modport mon(
      input req_valid,
      input req_addr,
      input req_len,
      input req_ready,
      input data_valid,
      input data,
      input data_last,
      input data_ready,
      input rsp_valid,
      input rsp_err,
      input rsp_resp,
      input rsp_ready
  );
endinterface
