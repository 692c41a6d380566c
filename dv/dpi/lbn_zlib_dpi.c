#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* import "DPI-C" function int unsigned lbn_zlib_crc32(input byte unsigned buf_data[], input int len); */
unsigned int lbn_zlib_crc32(const svOpenArrayHandle buf_data, int len) {
  const unsigned char *data;
  unsigned long crc = crc32(0L, Z_NULL, 0);
  int size = svSize(buf_data, 1);

  if (len < 0 || len > size) {
    len = size;
  }

  data = (const unsigned char *)svGetArrayPtr(buf_data);
  if (data != NULL) {
    return (unsigned int)crc32(crc, data, (uInt)len);
  }

  /* simulators that do not expose a flat array get one byte at a time */
  for (int i = 0; i < len; i++) {
    const unsigned char *elem =
        (const unsigned char *)svGetArrElemPtr1(buf_data, svLow(buf_data, 1) + i);
    crc = crc32(crc, elem, 1);
  }
  return (unsigned int)crc;
}

#ifdef __cplusplus
}
#endif
