// CRC and character-class table lookups over a repeating message

static unsigned int crc_table[256];
static unsigned char class_table[256];
static const char message[] = "GET /index.html HTTP/1.1 Host: example 200 OK\n";
static volatile unsigned int polynomial = 0xEDB88320u;
static unsigned int histogram[8];

// Fill the CRC table and the character classes
static void build(void) {
  for (unsigned int i = 0; i < 256; i++) {
    unsigned int crc = i;
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ ((crc & 1) ? polynomial : 0);
    }
    crc_table[i] = crc;
    if (i >= '0' && i <= '9') {
      class_table[i] = 1;
    } else if ((i | 0x20) >= 'a' && (i | 0x20) <= 'z') {
      class_table[i] = 2;
    } else if (i == ' ' || i == '\n') {
      class_table[i] = 3;
    } else {
      class_table[i] = 4;
    }
  }
}

int main(void) {
  unsigned int crc = 0;
  build();
  for (int pass = 0; pass < 110; pass++) {
    crc = ~0u;
    for (int i = 0; message[i] != 0; i++) {
      unsigned char byte = (unsigned char)message[i];
      crc = (crc >> 8) ^ crc_table[(crc ^ byte) & 0xff];
      histogram[class_table[byte] & 7]++;
    }
  }
  return (int)((crc ^ histogram[2]) & 1);
}
