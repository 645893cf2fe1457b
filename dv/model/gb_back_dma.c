/* DMA record model */
#include "gb_model_back.h"

/* frame status bit of a slot that fails the CRC recomputed by the DMA */
#define GBM_FRAME_STATUS_BUF_ERROR 9

#ifdef __cplusplus
extern "C" {
#endif
int gbm_dma_status(int status, int crc_residue);
#ifdef __cplusplus
}
#endif

int gbm_rec_bytes(int payload_len)
{
    return GBM_REC_HDR_BYTES + 4 * ((payload_len + 3) / 4);
}

uint32_t gbm_rec_word0(int payload_len, int ring, int seq)
{
    return ((uint32_t)payload_len & 0xFFFFu) | (((uint32_t)ring & 3u) << 16) | (((uint32_t)seq & 0xFFu) << 24);
}

int gbm_dma_free(uint32_t size, uint32_t rptr, uint32_t iptr)
{
    size &= ~3u;
    if (size < 8)
        return -1;
    return (int)((((rptr & ~3u) + 2 * size) - (iptr & ~3u) - 4) % size);
}

int gbm_dma_bursts(uint32_t base, uint32_t size, uint32_t offset, int record_bytes, gbm_burst_t *bursts, int max)
{
    uint32_t o = offset & ~3u;
    int words = record_bytes / 4;
    int count = 0;

    base &= ~3u;
    size &= ~3u;
    while (words > 0 && count < max) {
        uint32_t addr = base + o;
        int len = words < 16 ? words : 16;
        int to_4k = (int)((4096u - (addr % 4096u)) / 4u);
        int to_end = (int)((size - o) / 4u);
        if (to_4k < len)
            len = to_4k;
        if (to_end < len)
            len = to_end;
        bursts[count].addr = addr;
        bursts[count].beats = len;
        count++;
        words -= len;
        o = (o + 4u * (uint32_t)len) % size;
    }
    return count;
}

/* Frame status as the DMA writes it: a frame that passed its CRC in frame
   sync but whose slot no longer gives a zero CRC residue gets the
   buffer-error bit. */
int gbm_dma_status(int status, int crc_residue)
{
    uint32_t word = (uint32_t)status;

    if ((word & 1u) && (crc_residue & 0xFFFF) != 0)
        word |= 1u << GBM_FRAME_STATUS_BUF_ERROR;
    return (int)word;
}
