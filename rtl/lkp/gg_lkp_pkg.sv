// Lookup table entries, command layouts and hash functions
package gg_lkp_pkg;
  import gg_pkg::*;

  localparam int FDB_SET_W = $clog2(FDB_SETS);
  localparam int FDB_WAY_W = $clog2(FDB_WAYS);
  localparam int STREAM_SET_W = $clog2(STREAM_SETS);
  localparam int STREAM_WAY_W = $clog2(STREAM_WAYS);
  localparam int TCAM_W = $clog2(STREAM_TCAM);
  localparam int VLAN_W = $clog2(NUM_VLANS);

  // Link-local block 01-80-C2-00-00-00 to 0F, compared above the low nibble
  localparam logic [MAC_W-5:0] LINK_LOCAL_PREFIX = 44'h0180_c200_000;

  typedef struct packed {
    logic [PCP_W-1:0] pcp;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] da;
  } stream_key_t;

  typedef struct packed {
    logic valid;
    stream_key_t key;
    logic no_learn;
    gg_inst_t handle;
  } stream_entry_t;

  typedef struct packed {
    logic valid;
    stream_key_t value;
    stream_key_t mask;
    logic no_learn;
    gg_inst_t handle;
  } tcam_entry_t;

  // Learned entries keep their port in the low bits of dest
  typedef struct packed {
    logic valid;
    logic is_static;
    logic hit;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] mac;
    gg_pmask_t dest;
  } fdb_entry_t;

  typedef fdb_entry_t [FDB_WAYS-1:0] fdb_row_t;

  typedef struct packed {
    gg_pmask_t untag;
    gg_pmask_t member;
  } vlan_entry_t;

  typedef struct packed {
    logic learn_en;
    logic filter_en;
    logic [PCP_W-1:0] def_prio;
    logic [VID_W-1:0] pvid;
  } port_in_t;

  // Command data fields
  localparam int CMD_MAC_LSB = 0;
  localparam int CMD_VID_LSB = 48;
  localparam int CMD_VALID_BIT = 63;
  localparam int CMD_HANDLE_LSB = 64;
  localparam int CMD_NO_LEARN_BIT = 75;
  localparam int CMD_MASK_LSB = 128;
  localparam int CMD_FDB_VALID_BIT = 60;
  localparam int CMD_FDB_STATIC_BIT = 61;
  localparam int CMD_FDB_HIT_BIT = 62;
  localparam int CMD_FDB_MASK_LSB = 64;
  localparam int CMD_FDB_PORT_LSB = 80;

  // Set index of the stream table: XOR of the eight bytes of {0, PCP, VID, DA}
  function automatic logic [STREAM_SET_W-1:0] stream_hash(stream_key_t key);
    logic [63:0] bits;
    logic [STREAM_SET_W-1:0] set;
    bits = 64'(key);
    set  = '0;
    for (int i = 0; i < 8; i++) begin
      set = set ^ bits[8*i+:8];
    end
    return set;
  endfunction

  // Set index of the FDB: XOR of the 11-bit pieces of {0, VID, MAC}
  function automatic logic [FDB_SET_W-1:0] fdb_hash(logic [MAC_W-1:0] mac, logic [VID_W-1:0] vid);
    logic [65:0] bits;
    logic [FDB_SET_W-1:0] set;
    bits = 66'({vid, mac});
    set  = '0;
    for (int i = 0; i < 6; i++) begin
      set = set ^ bits[11*i+:11];
    end
    return set;
  endfunction

endpackage
