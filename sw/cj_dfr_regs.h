/* Cluj-DFR register map (APB, byte offsets) */
#ifndef CJ_DFR_REGS_H
#define CJ_DFR_REGS_H

/* Control and status */
#define CJ_DFR_CTRL                            0x000u
#define CJ_DFR_CTRL_ENABLE_SHIFT               0u
#define CJ_DFR_CTRL_ENABLE_MASK                0x00000001u

#define CJ_DFR_STATUS                          0x004u
#define CJ_DFR_STATUS_DRAINED_SHIFT            0u
#define CJ_DFR_STATUS_DRAINED_MASK             0x00000001u
#define CJ_DFR_STATUS_ROUTER_DRAINED_SHIFT     1u
#define CJ_DFR_STATUS_ROUTER_DRAINED_MASK      0x00000002u
#define CJ_DFR_STATUS_EP_DRAINED_SHIFT         8u
#define CJ_DFR_STATUS_EP_DRAINED_MASK          0x0000FF00u

/* Routing state, writable only while disabled and drained */
#define CJ_DFR_IDS                             0x008u
#define CJ_DFR_IDS_GROUP_SHIFT                 0u
#define CJ_DFR_IDS_GROUP_MASK                  0x000000FFu
#define CJ_DFR_IDS_ROUTER_SHIFT                8u
#define CJ_DFR_IDS_ROUTER_MASK                 0x00000F00u

#define CJ_DFR_GROUP_COUNT                     0x00Cu
#define CJ_DFR_GROUP_COUNT_COUNT_SHIFT         0u
#define CJ_DFR_GROUP_COUNT_COUNT_MASK          0x000001FFu
#define CJ_DFR_GROUP_COUNT_MAX                 129u

#define CJ_DFR_ROUTER_COUNT                    0x010u
#define CJ_DFR_ROUTER_COUNT_COUNT_SHIFT        0u
#define CJ_DFR_ROUTER_COUNT_COUNT_MASK         0x0000001Fu
#define CJ_DFR_ROUTER_COUNT_MAX                16u

#define CJ_DFR_INCARNATION                     0x014u
#define CJ_DFR_INCARNATION_VALUE_SHIFT         0u
#define CJ_DFR_INCARNATION_VALUE_MASK          0x000000FFu

/* Routing modes and power */
#define CJ_DFR_MODE                            0x018u
#define CJ_DFR_MODE_REQUEST_SHIFT              0u
#define CJ_DFR_MODE_REQUEST_MASK               0x00000003u
#define CJ_DFR_MODE_RESPONSE_SHIFT             2u
#define CJ_DFR_MODE_RESPONSE_MASK              0x0000000Cu
#define CJ_DFR_MODE_MINIMAL                    0u
#define CJ_DFR_MODE_VALIANT                    1u
#define CJ_DFR_MODE_UGAL_LOCAL                 2u
#define CJ_DFR_MODE_PROGRESSIVE                3u

#define CJ_DFR_UGAL_THRESHOLD                  0x01Cu
#define CJ_DFR_UGAL_THRESHOLD_VALUE_SHIFT      0u
#define CJ_DFR_UGAL_THRESHOLD_VALUE_MASK       0x000000FFu

#define CJ_DFR_SLEEP_PENALTY                   0x020u
#define CJ_DFR_SLEEP_PENALTY_VALUE_SHIFT       0u
#define CJ_DFR_SLEEP_PENALTY_VALUE_MASK        0x000003FFu

#define CJ_DFR_IDLE_TIME                       0x024u
#define CJ_DFR_IDLE_TIME_CYCLES_SHIFT          0u
#define CJ_DFR_IDLE_TIME_CYCLES_MASK           0x0000FFFFu

#define CJ_DFR_WAKE_LATENCY                    0x028u
#define CJ_DFR_WAKE_LATENCY_CYCLES_SHIFT       0u
#define CJ_DFR_WAKE_LATENCY_CYCLES_MASK        0x0000FFFFu

/* Endpoint timing */
#define CJ_DFR_LIFETIME                        0x02Cu
#define CJ_DFR_LIFETIME_CYCLES_SHIFT           0u
#define CJ_DFR_LIFETIME_CYCLES_MASK            0x0000FFFFu

#define CJ_DFR_TIMEOUT                         0x030u
#define CJ_DFR_TIMEOUT_CYCLES_SHIFT            0u
#define CJ_DFR_TIMEOUT_CYCLES_MASK             0x000FFFFFu

/* Class caps on the shared buffer pool */
#define CJ_DFR_CLASS_CAP_LOCAL                 0x034u
#define CJ_DFR_CLASS_CAP_GLOBAL                0x038u
#define CJ_DFR_CLASS_CAP_REQUEST_SHIFT         0u
#define CJ_DFR_CLASS_CAP_REQUEST_MASK          0x000003FFu
#define CJ_DFR_CLASS_CAP_RESPONSE_SHIFT        16u
#define CJ_DFR_CLASS_CAP_RESPONSE_MASK         0x03FF0000u

/* Interrupts */
#define CJ_DFR_INT_STATUS                      0x03Cu
#define CJ_DFR_INT_MASK                        0x040u
#define CJ_DFR_INT_ROUTE_DROP                  0x00000001u
#define CJ_DFR_INT_TIMEOUT                     0x00000002u
#define CJ_DFR_INT_LATE_RESPONSE               0x00000004u
#define CJ_DFR_INT_DECODE_ERROR                0x00000008u
#define CJ_DFR_INT_LIFETIME_DROP               0x00000010u

/* Port roles and neighbours */
#define CJ_DFR_PORT_CFG(port)                  (0x080u + 4u * (port))
#define CJ_DFR_PORT_CFG_ROLE_SHIFT             0u
#define CJ_DFR_PORT_CFG_ROLE_MASK              0x00000007u
#define CJ_DFR_PORT_CFG_NEIGHBOUR_SHIFT        8u
#define CJ_DFR_PORT_CFG_NEIGHBOUR_MASK         0x00007F00u
#define CJ_DFR_ROLE_DISABLED                   0u
#define CJ_DFR_ROLE_TERMINAL                   1u
#define CJ_DFR_ROLE_LOCAL                      2u
#define CJ_DFR_ROLE_GLOBAL                     3u
#define CJ_DFR_ROLE_LOOPBACK                   4u

/* localport[from][to], four 5-bit entries per register */
#define CJ_DFR_LOCALPORT(from, to)             (0x100u + 16u * (from) + 4u * ((to) / 4u))
#define CJ_DFR_LOCALPORT_SHIFT(to)             (8u * ((to) % 4u))
#define CJ_DFR_LOCALPORT_MASK(to)              (0x1Fu << CJ_DFR_LOCALPORT_SHIFT(to))

/* owner[link] */
#define CJ_DFR_OWNER(link)                     (0x200u + 4u * (link))
#define CJ_DFR_OWNER_PORT_SHIFT                0u
#define CJ_DFR_OWNER_PORT_MASK                 0x0000001Fu
#define CJ_DFR_OWNER_ROUTER_SHIFT              8u
#define CJ_DFR_OWNER_ROUTER_MASK               0x00000F00u

/* Router event counters */
#define CJ_DFR_NONMINIMAL                      0x400u
#define CJ_DFR_PROGRESSIVE                     0x404u
#define CJ_DFR_BELLOW_CONFLICTS                0x408u
#define CJ_DFR_ROUTE_DROPS                     0x40Cu

/* Endpoint event counters */
#define CJ_DFR_EP_REQUESTS(ep)                 (0x500u + 32u * (ep))
#define CJ_DFR_EP_TIMEOUTS(ep)                 (0x504u + 32u * (ep))
#define CJ_DFR_EP_LATE_RESPONSES(ep)           (0x508u + 32u * (ep))
#define CJ_DFR_EP_DECODE_ERRORS(ep)            (0x50Cu + 32u * (ep))
#define CJ_DFR_EP_LIFETIME_DROPS(ep)           (0x510u + 32u * (ep))
#define CJ_DFR_EP_CUT_PACKETS(ep)              (0x514u + 32u * (ep))

/* Port event counters */
#define CJ_DFR_PORT_FLITS_IN(port)             (0x600u + 16u * (port))
#define CJ_DFR_PORT_FLITS_OUT(port)            (0x604u + 16u * (port))
#define CJ_DFR_PORT_SLEEP_CYCLES(port)         (0x608u + 16u * (port))
#define CJ_DFR_PORT_WAKES(port)                (0x60Cu + 16u * (port))

/* Reset values */
#define CJ_DFR_SLEEP_PENALTY_RESET             0x00000020u
#define CJ_DFR_WAKE_LATENCY_RESET              0x00000040u
#define CJ_DFR_LIFETIME_RESET                  0x00004000u
#define CJ_DFR_TIMEOUT_RESET                   0x00010000u
#define CJ_DFR_CLASS_CAP_LOCAL_RESET           0x00220022u
#define CJ_DFR_CLASS_CAP_GLOBAL_RESET          0x01720172u

#endif
