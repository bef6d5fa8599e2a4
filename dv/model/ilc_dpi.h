#ifndef ILC_DPI_H
#define ILC_DPI_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Open arrays are walked from the left bound to the right one, so an actual
// declared [0:N-1] or as a dynamic array gives element 0 first.
int  ilc_dpi_size(const svOpenArrayHandle h);
void ilc_dpi_get_bytes(const svOpenArrayHandle h, uint8_t *dst, int count);
void ilc_dpi_put_bytes(const svOpenArrayHandle h, const uint8_t *src, int count);
void ilc_dpi_put_ints(const svOpenArrayHandle h, const int *src, int count);
void ilc_dpi_get_ints(const svOpenArrayHandle h, int *dst, int count);

#ifdef __cplusplus
}
#endif

#endif
