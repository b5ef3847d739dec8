// Packets of the queue unit testbench
package tb_cs_bm_queue_pkg;

  localparam int PLANT_NONE = -1;
  localparam int PLANT_LINK_SBE = 0;
  localparam int PLANT_LINK_DBE = 1;
  localparam int PLANT_PKT_SBE = 2;
  localparam int PLANT_PKT_DBE = 3;

  // One packet as the ingress stores it. planted is the kind of RAM error
  // planted for it (PLANT_NONE to PLANT_PKT_DBE), in the link word of cell
  // planted_cell or in its packet link word. cut_at is the cell that ends the
  // packet after a double-bit error in its link word.
  class packet_c;
    int input_idx;
    int port;
    int prio;
    int length;
    int cells;
    bit bad;
    int addrs[$];
    longint append_cycle;
    int planted;
    int planted_cell;
    int cut_at;
    bit pkt_dbe;

    function new();
      planted = PLANT_NONE;
      planted_cell = -1;
      cut_at = -1;
      pkt_dbe = 1'b0;
      append_cycle = 0;
    endfunction
  endclass

endpackage
