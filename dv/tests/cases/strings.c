// Tokenizing, keyword matching and case folding of a fixed text

static const char text[] =
    "if x then return y else while z do begin end for each item in list "
    "return value if done then break end";
static const char *const keywords[] = {"if", "then", "else", "while", "do",
                                       "begin", "end", "return", "for"};
static char folded[sizeof text];
static unsigned char upper_table[256];

static int length(const char *string) {
  int count = 0;
  while (string[count] != 0) {
    count++;
  }
  return count;
}

static int equal(const char *word, int size, const char *keyword) {
  for (int i = 0; i < size; i++) {
    if (keyword[i] != word[i]) {
      return 0;
    }
  }
  return keyword[size] == 0;
}

int main(void) {
  int matches = 0;
  for (int i = 0; i < 256; i++) {
    upper_table[i] = (i >= 'a' && i <= 'z') ? (unsigned char)(i - 32) : (unsigned char)i;
  }
  for (int pass = 0; pass < 17; pass++) {
    int size = length(text);
    int start = 0;

    // Split into words and look each one up in the keyword list
    for (int i = 0; i <= size; i++) {
      if (text[i] == ' ' || text[i] == 0) {
        for (int k = 0; k < 9; k++) {
          matches += equal(&text[start], i - start, keywords[k]);
        }
        start = i + 1;
      }
    }

    // Fold the text to upper case
    for (int i = 0; i < size; i++) {
      folded[i] = (char)upper_table[(unsigned char)text[i]];
    }
  }
  return (matches + folded[3]) & 1;
}
