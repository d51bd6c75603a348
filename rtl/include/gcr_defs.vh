`ifndef GCR_DEFS_VH
`define GCR_DEFS_VH

// widths
`define GCR_VA_W        64
`define GCR_PA_W        56
`define GCR_PPN_W       44
`define GCR_GPA_W       59
`define GCR_RSP_GPA_W   64
`define GCR_VPN_W       47
`define GCR_ASID_W      16
`define GCR_VMID_W      14
`define GCR_DOM_W       4
`define GCR_TAG_W       8
`define GCR_CAUSE_W     5
`define GCR_MODE_W      4
`define GCR_KIND_W      2
`define GCR_SIZE_W      3
`define GCR_LEVEL_W     3
`define GCR_ACC_W       2
`define GCR_PRIV_W      2
`define GCR_STATUS_W    2
`define GCR_S1PERM_W    7
`define GCR_GPERM_W     6
`define GCR_SET_W_MAX   9
`define GCR_BANK_W      2
`define GCR_NBANKS      4
`define GCR_KEYGEN_W    2
`define GCR_KEY_W       192
`define GCR_FOLD_W      11
`define GCR_SRC_W       6
`define GCR_MENTRY_W    3
`define GCR_MISS_ENTRIES 8
`define GCR_MSHRS       2
`define GCR_QUOTA_W     7
`define GCR_AXI_ID_W    3
`define GCR_AXI_DATA_W  64
`define GCR_CT_DL_W     16
`define GCR_PTE_WIDTH   64

// stored domain tag, as wide as NDOMAINS needs
`define GCR_DOMTAG_W(n) (((n) > 8) ? 4 : (((n) > 4) ? 3 : (((n) > 2) ? 2 : 1)))

// access type
`define GCR_ACC_FETCH   2'd0
`define GCR_ACC_LOAD    2'd1
`define GCR_ACC_STORE   2'd2
`define GCR_ACC_HLVX    2'd3

// privilege
`define GCR_PRIV_U      2'd0
`define GCR_PRIV_S      2'd1
`define GCR_PRIV_M      2'd3

// satp, vsatp and hgatp modes (hgatp uses the same codes for the x4 modes)
`define GCR_MODE_BARE   4'd0
`define GCR_MODE_SV39   4'd8
`define GCR_MODE_SV48   4'd9
`define GCR_MODE_SV57   4'd10

// entry kind
`define GCR_KIND_S      2'd0
`define GCR_KIND_VS     2'd1
`define GCR_KIND_G      2'd2

// page size
`define GCR_SIZE_4K     3'd0
`define GCR_SIZE_64K    3'd1
`define GCR_SIZE_2M     3'd2
`define GCR_SIZE_1G     3'd3
`define GCR_SIZE_512G   3'd4
`define GCR_SIZE_256T   3'd5

// first-stage size in a stored l2 entry: 0 is the entry's own size (4 KiB, or 64 KiB when
// marked napot), 1 to 4 are 2 MiB to 256 TiB
`define GCR_S1CODE_W    3
`define GCR_S1CODE_OWN  3'd0
`define GCR_S1CODE(size) (((size) < `GCR_SIZE_2M) ? `GCR_S1CODE_OWN : ((size) - 3'd1))
`define GCR_S1CODE_SIZE(code, own) (((code) == `GCR_S1CODE_OWN) ? (own) : ((code) + 3'd1))

// svnapot: a level-0 leaf with n set and this ppn[3:0] is a 64 KiB page
`define GCR_NAPOT_BITS  4
`define GCR_NAPOT_PPN   4'b1000

// translation status
`define GCR_ST_OK       2'd0
`define GCR_ST_PF       2'd1
`define GCR_ST_GPF      2'd2
`define GCR_ST_AF       2'd3

// fence type
`define GCR_FENCE_SFENCE 2'd0
`define GCR_FENCE_VVMA   2'd1
`define GCR_FENCE_GVMA   2'd2

// fence operation, and the fence slots that each core has
`define GCR_FOP_FENCE    2'd0
`define GCR_FOP_INVAL    2'd1
`define GCR_FOP_ORDER    2'd2
`define GCR_FENCE_SLOTS  2

// exception codes
`define GCR_CAUSE_FETCH_AF  5'd1
`define GCR_CAUSE_LOAD_AF   5'd5
`define GCR_CAUSE_STORE_AF  5'd7
`define GCR_CAUSE_FETCH_PF  5'd12
`define GCR_CAUSE_LOAD_PF   5'd13
`define GCR_CAUSE_STORE_PF  5'd15
`define GCR_CAUSE_FETCH_GPF 5'd20
`define GCR_CAUSE_LOAD_GPF  5'd21
`define GCR_CAUSE_STORE_GPF 5'd23

// pte bits
`define GCR_PTE_V       0
`define GCR_PTE_R       1
`define GCR_PTE_W       2
`define GCR_PTE_X       3
`define GCR_PTE_U       4
`define GCR_PTE_G       5
`define GCR_PTE_A       6
`define GCR_PTE_D       7
`define GCR_PTE_PPN     53:10
`define GCR_PTE_RSVD    60:54
`define GCR_PTE_PBMT    62:61
`define GCR_PTE_N       63

// first-stage leaf bits
`define GCR_S1_R        0
`define GCR_S1_W        1
`define GCR_S1_X        2
`define GCR_S1_U        3
`define GCR_S1_G        4
`define GCR_S1_A        5
`define GCR_S1_D        6

// g-stage leaf bits
`define GCR_GS_R        0
`define GCR_GS_W        1
`define GCR_GS_X        2
`define GCR_GS_U        3
`define GCR_GS_A        4
`define GCR_GS_D        5

// core translate request
`define GCR_XREQ_TAG     7:0
`define GCR_XREQ_VA      71:8
`define GCR_XREQ_ACC     73:72
`define GCR_XREQ_PRIV    75:74
`define GCR_XREQ_VIRT    76
`define GCR_XREQ_SUM     77
`define GCR_XREQ_MXR     78
`define GCR_XREQ_GMXR    79
`define GCR_XREQ_ASID    95:80
`define GCR_XREQ_VMID    109:96
`define GCR_XREQ_DOM     113:110
`define GCR_XREQ_S1MODE  117:114
`define GCR_XREQ_S1PPN   161:118
`define GCR_XREQ_GMODE   165:162
`define GCR_XREQ_GPPN    209:166
`define GCR_XREQ_ADUE    210
`define GCR_XREQ_GADUE   211
`define GCR_XREQ_W       212

// core translate response
`define GCR_XRSP_TAG     7:0
`define GCR_XRSP_PA      63:8
`define GCR_XRSP_FAULT   64
`define GCR_XRSP_CAUSE   69:65
`define GCR_XRSP_GPA     133:70
`define GCR_XRSP_IMPL    134
`define GCR_XRSP_IMPLW   135
`define GCR_XRSP_W       136

// walk context, the low bits of an l2 request and of a walk request
`define GCR_CTX_VPN      46:0
`define GCR_CTX_KIND     48:47
`define GCR_CTX_ASID     64:49
`define GCR_CTX_VMID     78:65
`define GCR_CTX_DOM      82:79
`define GCR_CTX_GMXR     83
`define GCR_CTX_S1MODE   87:84
`define GCR_CTX_S1PPN    131:88
`define GCR_CTX_GMODE    135:132
`define GCR_CTX_GPPN     179:136
`define GCR_CTX_W        180

// l2 request, mshr to bank
`define GCR_L2REQ_CTX    179:0
`define GCR_L2REQ_SET    188:180
`define GCR_L2REQ_BANK   190:189
`define GCR_L2REQ_KEYGEN 192:191
`define GCR_L2REQ_FORCED 193
`define GCR_L2REQ_CT     194
`define GCR_L2REQ_SRC    200:195
`define GCR_L2REQ_PACC   210:201
`define GCR_L2REQ_W      211

// what a private walk checks and updates for its one request, in l2 requests, miss-table
// entries and walk requests
`define GCR_PACC_ACC     1:0
`define GCR_PACC_PRIV    3:2
`define GCR_PACC_SUM     4
`define GCR_PACC_MXR     5
`define GCR_PACC_ADUE    6
`define GCR_PACC_GADUE   7
`define GCR_PACC_PRIVATE 8
// detached by a fence: walks alone, answers its own waiters and fills nothing
`define GCR_PACC_DETACH  9
`define GCR_PACC_W       10

// translation behind a response held in an l1, matched against fence broadcasts. the low
// fields are laid out as in the walk context
`define GCR_HCTX_VPN     46:0
`define GCR_HCTX_KIND    48:47
`define GCR_HCTX_ASID    64:49
`define GCR_HCTX_VMID    78:65
`define GCR_HCTX_DOM     82:79
`define GCR_HCTX_SIZE    85:83
`define GCR_HCTX_S1SIZE  88:86
`define GCR_HCTX_GLOBAL  89
// the response carries a page-table translation or a fault, so that a fence can match it
`define GCR_HCTX_PAGE    90
`define GCR_HCTX_W       91

// source id inside GCR_L2REQ_SRC: {core, tlb, mshr}
`define GCR_SRC_MSHR     0
`define GCR_SRC_TLB      1
`define GCR_SRC_CORE     5:2

// translation result, shared by walk results and l2 responses
`define GCR_XRES_STATUS  1:0
`define GCR_XRES_PPN     45:2
`define GCR_XRES_SIZE    48:46
`define GCR_XRES_S1SIZE  51:49
`define GCR_XRES_S1PERM  58:52
`define GCR_XRES_GPERM   64:59
`define GCR_XRES_GPAGE   111:65
`define GCR_XRES_IMPL    112
`define GCR_XRES_S1VALID 113
// the guest-page fault came from the implicit write of a vs-stage update
`define GCR_XRES_IMPLW   114
// the guest-page fault of an implicit read was an a bit, which an update can set
`define GCR_XRES_ABIT    115
// a private walk gave up its update; nothing is filled and the request walks again
`define GCR_XRES_URETRY  116
`define GCR_XRES_W       117

// on a guest-page fault from a walk the ppn field carries the gpa page offset
`define GCR_XRES_GOFF    13:2

// l2 response, bank to l1; a fill carries the fence epoch of its s1 cycle. a detached
// response answers its waiters and is never filled
`define GCR_L2RSP_XRES   116:0
`define GCR_L2RSP_RETRY  117
`define GCR_L2RSP_WALK   118
`define GCR_L2RSP_EPOCH  124:119
`define GCR_L2RSP_DETACH 125
`define GCR_L2RSP_W      126

// axi response codes
`define GCR_RESP_OKAY    2'd0
`define GCR_RESP_EXOKAY  2'd1
`define GCR_RESP_SLVERR  2'd2
`define GCR_RESP_DECERR  2'd3

// fence broadcasts counted modulo 2^GCR_EPOCH_W
`define GCR_EPOCH_W      6

// walk request, allocator to walker
`define GCR_WREQ_CTX     179:0
`define GCR_WREQ_CT      180
`define GCR_WREQ_BANK    182:181
`define GCR_WREQ_ENTRY   185:183
`define GCR_WREQ_PACC    195:186
`define GCR_WREQ_W       196

// walk result, walker to bank; a detached walk fills nothing
`define GCR_WRES_XRES    116:0
`define GCR_WRES_BANK    118:117
`define GCR_WRES_ENTRY   121:119
`define GCR_WRES_DETACH  122
`define GCR_WRES_W       123

// fence and flush filter
`define GCR_FENCE_TYPE   1:0
`define GCR_FENCE_AV     2
`define GCR_FENCE_VPN    49:3
`define GCR_FENCE_ASV    50
`define GCR_FENCE_ASID   66:51
`define GCR_FENCE_VMV    67
`define GCR_FENCE_VMID   81:68
`define GCR_FENCE_DOM    85:82
`define GCR_FENCE_DONLY  86
`define GCR_FENCE_W      87

// l2 set array entry, one way of a set word
`define GCR_L2E_VPN      46:0
`define GCR_L2E_ASID     62:47
`define GCR_L2E_VMID     76:63
`define GCR_L2E_PPN      120:77
`define GCR_L2E_S1SIZE   123:121
`define GCR_L2E_S1PERM   130:124
`define GCR_L2E_GPERM    136:131
`define GCR_L2E_GMXR     137
`define GCR_L2E_W        138

// walk fault record, l1 to the fault queue
`define GCR_FREC_CORE    3:0
`define GCR_FREC_DOM     7:4
`define GCR_FREC_CAUSE   12:8
`define GCR_FREC_IMPL    13
`define GCR_FREC_VA      77:14
`define GCR_FREC_GPA     141:78
`define GCR_FREC_W       142

// per-domain counters
`define GCR_CNT_LOOKUP   4'd0
`define GCR_CNT_HIT      4'd1
`define GCR_CNT_WALK     4'd2
`define GCR_CNT_PTE      4'd3
`define GCR_CNT_RETRY    4'd4
`define GCR_CNT_DROP     4'd5
`define GCR_CNT_WFAULT   4'd6
`define GCR_CNT_OVERRUN  4'd7
`define GCR_CNT_FENCE    4'd8
`define GCR_CNT_ADWRITE  4'd9
`define GCR_CNT_ADRETRY  4'd10
`define GCR_NCOUNTERS    11

// release, read from VERSION
`define GCR_VERSION_MAJOR 8'd1
`define GCR_VERSION_MINOR 8'd4

// features, read from FEATURES
`define GCR_FEATURE_SVNAPOT 0
`define GCR_FEATURE_SVADU   1
`define GCR_FEATURE_SV57    2
`define GCR_FEATURE_SVINVAL 3
`define GCR_FEATURES_W      4

`endif
