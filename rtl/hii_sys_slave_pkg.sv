// Types shared by the address, read and write channels of the system slave.
package hii_sys_slave_pkg;

  import hii_axi_pkg::axi_id_t;

  localparam int unsigned ReadSlots = 4;  // read beats between issue and the R register
  localparam int unsigned WriteBursts = 2;  // write bursts between issue and the B register
  localparam int unsigned TagWidth = $clog2(ReadSlots);

  typedef logic [TagWidth-1:0] tag_t;

  // Where a beat goes, or the error it answers without an access
  typedef enum logic [2:0] {
    BeatItcm,
    BeatDtcm,
    BeatMmr,
    BeatSlvErr,
    BeatDecErr
  } beat_kind_e;

  typedef struct packed {
    axi_id_t     id;
    logic [31:0] addr;
    logic [23:0] word;   // ITCM word, even DTCM word or register of the low half
    logic [2:0]  size;
    beat_kind_e  kind;
    logic        core;   // owner of the ITCM or register window
    logic        first;
    logic        last;
  } beat_t;

  // Downstream ports
  typedef enum logic [1:0] {
    PortItcm,
    PortDtcm,
    PortMmr
  } port_e;

  // Request of one channel: a TCM word access or one register access
  typedef struct packed {
    logic        valid;
    port_e       port;
    logic        core;
    logic        write;
    logic [23:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    tag_t        tag;
  } chan_req_t;

  typedef struct packed {
    logic        valid;
    tag_t        tag;
    logic [31:0] rdata;
    logic        error;
  } chan_rsp_t;

endpackage
