// Event and expectation types of the switch sequencer bench.
typedef enum int {
  EV_CLK,  // clk_req_o.state changed; val: new state
  EV_ISO,  // iso_en_o changed; val: new level
  EV_SAVE,  // ret_save_o changed
  EV_RESTORE,  // ret_restore_o changed
  EV_RST,  // rst_req_o changed
  EV_CTRL,  // one or more of the four controls changed; val: {lgcpwrn, lgcretn, rampwrn, ramretn}
  EV_SEG_ON,  // a segment enable rose; val: chain * 8 + index (chain 0 logic, 1 RAM)
  EV_CHAIN_OFF,  // every enable of a chain fell in one cycle; val: chain
  EV_SEG_BAD,  // some enables of a chain fell but not all; val: chain
  EV_AREQ,  // arbiter req rose; val: ram bit
  EV_REL,  // arbiter rel pulse
  EV_ACK,  // rsp.ack rose; val: result * 4 + mode
  EV_FAULT,  // rsp.fault rose; val: fault code * 16 + fault step
  EV_FAULT_CLR  // rsp.fault fell
} seq_ev_e;

typedef enum int {
  W_NONE,
  W_GNT,       // the grant pulse in the previous cycle
  W_ACK_HI,    // segment acknowledge high (synchronized); arg: chain * 8 + index
  W_CHAIN_LO,  // every acknowledge of a chain low (synchronized); arg: chain
  W_CLK,       // clk_rsp.state equal to arg, denied low
  W_DENIED,    // clk_rsp.denied high
  W_RST,       // rst_ack equal to arg
  W_GNT_HELD,  // a grant pulse since the chain's last arbiter request rose (second wait only)
  W_CLK_RUN    // clk_rsp.state RUN, denied low (a wait that cannot be withheld: RUN was asked
               // for by the previous request)
} seq_wait_e;

typedef struct {
  seq_ev_e     kind;
  int unsigned val;
  int unsigned mask;    // bits of val compared
  int          dly;     // minimum delay ticks since the previous group (-1 none)
  seq_wait_e   wkind;
  int unsigned warg;
  seq_wait_e   w2kind;  // a second wait, W_NONE or W_GNT_HELD
  int unsigned w2arg;
} seq_exp_t;

typedef struct {
  seq_ev_e     kind;
  int unsigned val;
} seq_ev_t;
