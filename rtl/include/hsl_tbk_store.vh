// Sizes of traceback's walked-run store and of the dispatch window.

localparam integer HSL_TBK_STORE_ITEMS = 64;  // directory slots
localparam integer HSL_TBK_STORE_SLOT_W = 6;
localparam integer HSL_TBK_STORE_PAGES = 64;
localparam integer HSL_TBK_STORE_PAGE_SEL_W = 6;
localparam integer HSL_TBK_STORE_PAGE_WORDS = 4;  // entries of two runs
localparam integer HSL_TBK_STORE_OFFSET_W = 2;
localparam integer HSL_TBK_STORE_COUNT_W = 8;  // entries of one item, at most 129
localparam integer HSL_TBK_WINDOW = 128;  // dispatch flags above the lowest item not walked
localparam integer HSL_TBK_WINDOW_W = 7;
