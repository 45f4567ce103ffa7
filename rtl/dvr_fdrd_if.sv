// Read port into the FD buffer: a slot and a bin for every chain at once
interface dvr_fdrd_if #(
    parameter int NUM_CHAINS = dvr_pkg::MAX_CHAINS
);
  import dvr_pkg::*;

  localparam int SLOT_W = 3;

  logic                  req_valid;
  logic                  req_ready;
  logic [    SLOT_W-1:0] req_slot;
  logic [ BIN_IDX_W-1:0] req_bin;
  logic                  req_release;
  logic                  req_priority;
  logic                  rsp_valid;
  bin_t [NUM_CHAINS-1:0] rsp_data;

  // Only the chest's port carries req_priority. The tracker and detector use
  // the plain modports, which leave it out, so nothing drives or reads it there.
  modport reader(
      output req_valid,
      input req_ready,
      output req_slot,
      output req_bin,
      output req_release,
      input rsp_valid,
      input rsp_data
  );
  modport buffer(
      input req_valid,
      output req_ready,
      input req_slot,
      input req_bin,
      input req_release,
      output rsp_valid,
      output rsp_data
  );
  modport priority_reader(
      output req_valid,
      input req_ready,
      output req_slot,
      output req_bin,
      output req_release,
      output req_priority,
      input rsp_valid,
      input rsp_data
  );
  modport priority_buffer(
      input req_valid,
      output req_ready,
      input req_slot,
      input req_bin,
      input req_release,
      input req_priority,
      output rsp_valid,
      output rsp_data
  );
endinterface
