`ifndef BZ_DEFS_VH
`define BZ_DEFS_VH

// size selection
// the layout build defines BZ_SIZE_LAYOUT, every other build is full size
`ifdef BZ_SIZE_LAYOUT
`define BZ_SET_BITS 8
`define BZ_BANK_BITS 0
`define BZ_TRK_BITS 4
`else
`define BZ_SET_BITS 12
`define BZ_BANK_BITS 4
`define BZ_TRK_BITS 6
`endif

// address
`define BZ_PA_W 46
`define BZ_LA_W 40
`define BZ_SLICE_ADDR_W 36
`define BZ_OFF_W 6
`define BZ_SLICE_W 4
`define BZ_TAG_W (`BZ_SLICE_ADDR_W - `BZ_SET_BITS)

// agents and identifiers
`define BZ_AGENTS 64
`define BZ_AGENT_W 6
`define BZ_GROUPS 16
`define BZ_GROUP_W 4
`define BZ_TXN_W 4
`define BZ_HID_W (`BZ_TRK_BITS + 1)
`define BZ_MHID_W 7
`define BZ_TRK_N (1 << `BZ_TRK_BITS)
`define BZ_TRK_GROUP_BITS 3
`define BZ_TRK_GROUPS (1 << (`BZ_TRK_BITS - `BZ_TRK_GROUP_BITS))
`define BZ_RECALL_N 8
`define BZ_RECALL_BITS 3

// request buffer
`define BZ_RB_N 96
`define BZ_RB_W 7
`define BZ_RB_IO_BASE 64
`define BZ_RB_IO_N 8
`define BZ_RB_SH_BASE 72
`define BZ_RB_SH_N 24
`define BZ_SH_MAX_PER_AGENT 4

// surrendered write-back buffers recorded per agent, one for each credit it can hold
`define BZ_SURR_N (1 + `BZ_SH_MAX_PER_AGENT)

// data buffer
`define BZ_DB_N 32
`define BZ_DB_W 5
`define BZ_DATA_W 256
`define BZ_STRB_W 32

// request opcodes (mesh and internal)
`define BZ_OP_W 4
`define BZ_OP_RD_SHARED 4'd0
`define BZ_OP_RD_UNIQUE 4'd1
`define BZ_OP_UPGRADE 4'd2
`define BZ_OP_RD_ONCE 4'd3
`define BZ_OP_WRITEBACK 4'd4
`define BZ_OP_EVICT 4'd5
`define BZ_OP_ATOMIC 4'd6
`define BZ_OP_SYNC 4'd7
`define BZ_OP_MESH_MAX 4'd7
`define BZ_OP_IO_READ 4'd8
`define BZ_OP_IO_WRITE 4'd9
`define BZ_OP_IO_WRITE_PART 4'd10
`define BZ_OP_DRAIN 4'd11
`define BZ_OP_SYNC_CANCEL 4'd12

// atomic operations
`define BZ_AOP_W 3
`define BZ_AOP_ADD 3'd0
`define BZ_AOP_SMIN 3'd1
`define BZ_AOP_SMAX 3'd2
`define BZ_AOP_UMIN 3'd3
`define BZ_AOP_UMAX 3'd4
`define BZ_AOP_SWAP 3'd5
`define BZ_AOP_CAS 3'd6

// synchronization word operations, in the aop field of a Sync request
`define BZ_SOP_W 2
`define BZ_SOP_READ 2'd0
`define BZ_SOP_TAKE 2'd1
`define BZ_SOP_WRITE 2'd2
`define BZ_SOP_CLEAR 2'd3
`define BZ_AOP_SYNC_MAX 3'd3

// word operation codes between the atomic unit and bz_sync
`define BZ_SYNC_OP_W 3
`define BZ_SYNC_OP_READ 3'd0
`define BZ_SYNC_OP_TAKE 3'd1
`define BZ_SYNC_OP_WRITE 3'd2
`define BZ_SYNC_OP_CLEAR 3'd3
`define BZ_SYNC_OP_CANCEL 3'd4

// synchronization word in memory
`define BZ_SW_W 64
`define BZ_SW_FULL 63
`define BZ_SW_VALUE_W 63
`define BZ_SW_VALUE 62:0
`define BZ_SW_HEAD 5:0
`define BZ_SW_TAIL 11:6
`define BZ_SW_WAITERS 12
`define BZ_SW_INDEX_W 3

// deferred-read table entry, one per agent, valid bits kept apart
`define BZ_SE_W 56
`define BZ_SE_TAKE 0
`define BZ_SE_TXN 4:1
`define BZ_SE_WORD 7:5
`define BZ_SE_PREV 13:8
`define BZ_SE_NEXT 19:14
`define BZ_SE_SLA 55:20
`define BZ_SYNC_WALK_MAX 64

// sync list error causes
`define BZ_SERR_W 3
`define BZ_SERR_DEFER 3'd1
`define BZ_SERR_WALK 3'd2
`define BZ_SERR_BOUND 3'd3
`define BZ_SERR_CANCEL 3'd4
`define BZ_SERR_CANCEL_READ 3'd5

// request flit, agent to home
`define BZ_REQ_W 66
`define BZ_REQ_OP 3:0
`define BZ_REQ_SRC 9:4
`define BZ_REQ_TXN 13:10
`define BZ_REQ_ADDR 59:14
`define BZ_REQ_LA 59:20
`define BZ_REQ_OFF 19:14
`define BZ_REQ_SHARED 60
`define BZ_REQ_MORE 61
`define BZ_REQ_AOP 64:62
`define BZ_REQ_ASIZE 65

// snoop flit, home to agent
`define BZ_SNP_W 66
`define BZ_SNP_OP 2:0
`define BZ_SNP_TGT 8:3
`define BZ_SNP_HID 15:9
`define BZ_SNP_LA 55:16
`define BZ_SNP_FWD_TGT 61:56
`define BZ_SNP_FWD_TXN 65:62

`define BZ_SNPOP_W 3
`define BZ_SNP_FWD_SHARED 3'd0
`define BZ_SNP_FWD_UNIQUE 3'd1
`define BZ_SNP_FWD_ONCE 3'd2
`define BZ_SNP_INV 3'd3
`define BZ_SNP_COPY 3'd4
`define BZ_SNP_RECALL 3'd5

// response flit, both directions
`define BZ_RSP_W 30
`define BZ_RSP_OP 2:0
`define BZ_RSP_NODE 8:3
`define BZ_RSP_HID 15:9
`define BZ_RSP_TXN 19:16
`define BZ_RSP_ERR 20
`define BZ_RSP_RCRED 21
`define BZ_RSP_GRANT 22
`define BZ_RSP_KEPT 23
`define BZ_RSP_DATA_HOME 24
`define BZ_RSP_FWDED 25
`define BZ_RSP_WBB 26
// bit 23 of a Comp that ends a deferred sync read, kept in a SnpResp
`define BZ_RSP_DEFERRED 23
`define BZ_RSP_COUNT 29:27

`define BZ_RSPOP_W 3
`define BZ_RSP_SNP_RESP 3'd0
`define BZ_RSP_COMP_ACK 3'd1
`define BZ_RSP_CREDIT_RET 3'd2
`define BZ_RSP_COMP 3'd4
`define BZ_RSP_SEND_DATA 3'd5
`define BZ_RSP_CREDIT 3'd6

// data flit, both directions
`define BZ_DAT_W 280
`define BZ_DAT_OP 1:0
`define BZ_DAT_NODE 7:2
`define BZ_DAT_HID 14:8
`define BZ_DAT_TXN 18:15
`define BZ_DAT_BEAT 19
`define BZ_DAT_LAST 20
`define BZ_DAT_STATE 22:21
`define BZ_DAT_ERR 23
`define BZ_DAT_DATA 279:24

`define BZ_DATOP_W 2
`define BZ_DAT_COMP_DATA 2'd0
`define BZ_DAT_SNP_DATA 2'd1
`define BZ_DAT_WB_DATA 2'd2
`define BZ_DAT_ATOMIC_DATA 2'd3

// hid of every sync value flit, which owes no CompAck
`define BZ_HID_SYNC 7'h7f

// state granted with data
`define BZ_GRANT_W 2
`define BZ_GRANT_COPY 2'd0
`define BZ_GRANT_S 2'd1
`define BZ_GRANT_E 2'd2
`define BZ_GRANT_M 2'd3

// request error codes
`define BZ_ERR_W 2
`define BZ_ERR_NONE 2'd0
`define BZ_ERR_OPCODE 2'd1
`define BZ_ERR_SLICE 2'd2
`define BZ_ERR_ALIGN 2'd3

// request source kinds
`define BZ_KIND_W 2
`define BZ_KIND_AGENT 2'd0
`define BZ_KIND_IO 2'd1
`define BZ_KIND_DRAIN 2'd2

// request payload kept in the request buffer ram
`define BZ_PL_W 29
`define BZ_PL_OP 3:0
`define BZ_PL_SRC 9:4
`define BZ_PL_TXN 13:10
`define BZ_PL_OFF 19:14
`define BZ_PL_SHARED 20
`define BZ_PL_AOP 23:21
`define BZ_PL_ASIZE 24
`define BZ_PL_ERR 26:25
`define BZ_PL_KIND 28:27

// filter entry
`define BZ_ST_W 2
`define BZ_ST_INV 2'd0
`define BZ_ST_UNIQUE 2'd1
`define BZ_ST_PTR 2'd2
`define BZ_ST_COARSE 2'd3
`define BZ_SHARERS_W 17
`define BZ_SHARERS_PTR0 5:0
`define BZ_SHARERS_PTR1 11:6
`define BZ_SHARERS_PTR1_V 12
`define BZ_SHARERS_VEC 15:0
`define BZ_SF_WAYS 16
`define BZ_WAY_W 4
`define BZ_PLRU_W 15
`define BZ_ECC_W 7
`define BZ_ENT_DATA_W (`BZ_TAG_W + `BZ_ST_W + `BZ_SHARERS_W)
`define BZ_ENT_W (`BZ_ENT_DATA_W + `BZ_ECC_W)
`define BZ_ROW_W (`BZ_SF_WAYS * `BZ_ENT_W + `BZ_PLRU_W)

// filter pipeline operations
`define BZ_SFOP_W 2
`define BZ_SFOP_LOOKUP 2'd0
`define BZ_SFOP_REMOVE 2'd1

// filter pipeline outcome at F2
`define BZ_SFST_W 3
`define BZ_SFST_OK 3'd0
`define BZ_SFST_WAIT_WAY 3'd1
`define BZ_SFST_WAIT_RECALL_ANY 3'd2
`define BZ_SFST_WAIT_RECALL_LINE 3'd3
`define BZ_SFST_RETRY 3'd4

// home action decided at F2
`define BZ_ACT_W 4
`define BZ_ACT_ERR 4'd0
`define BZ_ACT_RD 4'd1
`define BZ_ACT_FWD 4'd2
`define BZ_ACT_INV_RD 4'd3
`define BZ_ACT_INV_COMP 4'd4
`define BZ_ACT_SEND_DATA 4'd5
`define BZ_ACT_COMP 4'd6
`define BZ_ACT_RECALL_RD 4'd7
`define BZ_ACT_INV_WR 4'd8
`define BZ_ACT_COPY 4'd9
`define BZ_ACT_NONE 4'd10
`define BZ_ACT_DRAIN 4'd11

// axi
`define BZ_IOID_W 4
`define BZ_APB_ADDR_W 12
`define BZ_AXI_LEN_LINE 8'd1
`define BZ_AXI_SIZE_32B 3'd5
`define BZ_AXI_BURST_INCR 2'b01
`define BZ_AXI_RESP_OKAY 2'b00
`define BZ_AXI_RESP_SLVERR 2'b10

// link credits
`define BZ_LINK_CREDIT_REQ 8
`define BZ_LINK_CREDIT_RSP 8
`define BZ_LINK_CREDIT_DAT 4
`define BZ_LINK_CREDIT_W 4
`define BZ_LINK_CREDIT_MAX 15

// i/o port
`define BZ_IO_SLOTS 8
`define BZ_IO_SLOT_W 3
`define BZ_DB_IO_BASE 24

// atomic operand slots
`define BZ_AT_SLOTS 4
`define BZ_AT_SLOT_W 2

// snoop count
`define BZ_SNPCNT_W 7

`endif
