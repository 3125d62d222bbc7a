// AES-128 reference for the testbenches, from OpenSSL's libcrypto.
#include <openssl/evp.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Vectors are 128-bit SystemVerilog values; bits 127:120 are the first byte.
static void to_bytes(const svBitVecVal *value, unsigned char *bytes) {
  for (int i = 0; i < 16; i++) {
    int bit = 127 - 8 * i - 7;
    bytes[i] = (value[bit / 32] >> (bit % 32)) & 0xff;
  }
}

static void from_bytes(const unsigned char *bytes, svBitVecVal *value) {
  for (int w = 0; w < 4; w++) value[w] = 0;
  for (int i = 0; i < 16; i++) {
    int bit = 127 - 8 * i - 7;
    value[bit / 32] |= (svBitVecVal)bytes[i] << (bit % 32);
  }
}

void cb_aes128_encrypt(const svBitVecVal *key, const svBitVecVal *plain, svBitVecVal *cipher) {
  unsigned char key_bytes[16], in[16], out[32];
  int out_len = 0;
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
  to_bytes(key, key_bytes);
  to_bytes(plain, in);
  if (ctx == NULL || EVP_EncryptInit_ex(ctx, EVP_aes_128_ecb(), NULL, key_bytes, NULL) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1 ||
      EVP_EncryptUpdate(ctx, out, &out_len, in, 16) != 1 || out_len != 16) {
    fprintf(stderr, "FAIL aes_ref: OpenSSL encryption failed\n");
    exit(2);
  }
  EVP_CIPHER_CTX_free(ctx);
  from_bytes(out, cipher);
}

#ifdef __cplusplus
}
#endif
