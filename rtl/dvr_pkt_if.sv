// Packet control broadcast: parameters by tag and flushes
interface dvr_pkt_if;
  import dvr_pkg::*;

  logic             param_valid;
  logic [TAG_W-1:0] param_tag;
  pkt_param_t       param;
  logic             flush_valid;
  logic [TAG_W-1:0] flush_tag;

  modport ctrl(output param_valid, output param_tag, output param, output flush_valid, output flush_tag);
  modport unit(input param_valid, input param_tag, input param, input flush_valid, input flush_tag);
endinterface
