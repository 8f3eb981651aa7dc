// Pipeline control to the functional units

interface fdsp_issue_if;
  import fdsp_pkg::*;

  logic stall;
  packet_t dc_pkt;
  packet_t e1_pkt;
  dec_t [PACKET_UNITS-1:0] dc_dec;
  dec_t [PACKET_UNITS-1:0] e1_dec;
  logic [PACKET_UNITS-1:0] e1_pred;
  logic e1_kill;

  modport ctrl(
      output stall,
      output e1_kill,
      input dc_pkt,
      output e1_pkt,
      input dc_dec,
      input e1_dec,
      input e1_pred
  );

  modport dp(
      input stall,
      output dc_pkt
  );

  modport route(
      input stall,
      input dc_pkt,
      input e1_pkt,
      input dc_dec,
      input e1_dec,
      output e1_pred,
      input e1_kill
  );

  modport unit(
      input stall,
      input dc_pkt,
      input e1_pkt,
      input dc_dec,
      input e1_dec,
      input e1_pred,
      input e1_kill
  );
endinterface
