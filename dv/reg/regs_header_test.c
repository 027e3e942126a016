/* Compile check of the register header, with a few addresses worked by hand. */
#include "cw_olt_regs.h"

#define CW_CHECK(name, condition) typedef char name[(condition) ? 1 : -1]

CW_CHECK(bwa_alloc_address, CW_BWA_BASE + CW_BWA_ALLOC(3, CW_BWA_ALLOC_SIZE) == 0x710034ul);
CW_CHECK(bwa_onu_address, CW_BWA_BASE + CW_BWA_ONU(127) == 0x7301FCul);
CW_CHECK(global_alarm_address, CW_GLOBAL_BASE + CW_GLOBAL_ALARM == 0x000020ul);
CW_CHECK(dsq_port_map_address, CW_DSQ_BASE + CW_DSQ_PORT_MAP(4095) == 0x123FFCul);
CW_CHECK(usa_short_lead_address, CW_USA_BASE + CW_USA_SHORT_LEAD == 0x400020ul);
CW_CHECK(dsf_status_address, CW_DSF_BASE + CW_DSF_STATUS == 0x200010ul);
CW_CHECK(enc_shortened_high, CW_ENC_BASE + CW_ENC_SHORTENED + CW_ENC_HIGH_WORD == 0x30000Cul);
CW_CHECK(dec_stalls_address, CW_DEC_BASE + CW_DEC_STALLS == 0x500030ul);
CW_CHECK(usd_port_address, CW_USD_BASE + CW_USD_PORT(2) + CW_USD_PORT_FRAMES_DROPPED == 0x610028ul);
CW_CHECK(usd_alloc_address, CW_USD_BASE + CW_USD_ALLOC(3) + CW_USD_ALLOC_SKIPPED_BYTES == 0x62001Cul);
CW_CHECK(alarm_bits, (CW_ALARM_ALL & CW_ALARM_UNIT_TIMEOUT) != 0u);
CW_CHECK(stat_us_bytes_address, CW_STAT_BASE + CW_STAT_PORT_COUNTER(5, CW_STAT_US_BYTES) == 0xB40148ul);
CW_CHECK(stat_us_bytes_high, CW_STAT_BASE + CW_STAT_PORT_COUNTER(5, CW_STAT_US_BYTES) + CW_STAT_HIGH_WORD == 0xB4014Cul);
CW_CHECK(stat_hec_failed_address, CW_STAT_BASE + CW_STAT_ONU_COUNTER(255, CW_STAT_HEC_FAILED) == 0xB83FF8ul);
CW_CHECK(stat_events_lost_address, CW_STAT_BASE + CW_STAT_EVENTS_LOST(CW_STAT_BANK_HEC) == 0xB00024ul);
CW_CHECK(global_alarm_status_address, CW_GLOBAL_BASE + CW_GLOBAL_ALARM_STATUS == 0x000028ul);
CW_CHECK(msg_free_slots_address, CW_MSG_BASE + CW_MSG_FREE_SLOTS == 0x90002Cul);
CW_CHECK(rng_onu_eqd_address, CW_RNG_BASE + CW_RNG_ONU_EQD == 0x800038ul);
CW_CHECK(aes_onu_state_address, CW_AES_BASE + CW_AES_ONU_STATE(3) == 0xA0100Cul);

/* a fixed flow of 10 words in 2 bursts on ONU 5 */
unsigned long cw_regs_header_example(void);

unsigned long cw_regs_header_example(void)
{
    unsigned long mode = CW_BWA_MODE_ENABLE | (CW_BWA_CLASS_FIXED << CW_BWA_MODE_CLASS_SHIFT) |
                         ((2u - 1u) << CW_BWA_MODE_BURSTS_M1_SHIFT) | (5u << CW_BWA_MODE_ONU_SHIFT);
    unsigned long profile = CW_BWA_ONU_ENABLE | CW_BWA_ONU_RATE_25G | (2u << CW_BWA_ONU_PERIOD_SHIFT) | 52u;
    return mode ^ profile ^ (CW_BWA_BASE + CW_BWA_ALLOC(7, CW_BWA_ALLOC_MODE)) ^ CW_BWA_COMMIT_GO;
}
