  // tag losses at full rate inside capture windows; the model keeps the frame count, so timestamps, FRAME_ERRORS,
  // FRAME_ERR flags and the filled samples of every record are compared with it

  // one loss pattern starting at a stimulus frame
  function automatic void lose_words(longint unsigned at_frame, int first_channel, int count);
    for (int i = 0; i < count; i++)
      u0.u_adc.inject(at_frame + (first_channel + i) / 16, (first_channel + i) % 16, u0.u_adc.LOSE, 0);
  endfunction

  task automatic test_frame_loss();
    longint unsigned base;
    bring_up(512, 128, 64);

    // first window: the channel-15 and channel-0 words of consecutive frames (tags 13, 14, 1, 2, ..., 15, 0),
    // twice, then a lost channel 0, a lost channel 15, a duplicate and a mistag
    base = u0.u_adc.frame + 200;
    lose_words(base, 15, 2);
    lose_words(base + 20, 15, 2);
    lose_words(base + 40, 0, 1);
    lose_words(base + 60, 15, 1);
    u0.u_adc.inject(base + 80, 5, u0.u_adc.DUPLICATE, 0);
    u0.u_adc.inject(base + 100, 9, u0.u_adc.MISTAG, 0);
    u0.u_adc.add_impact(base + 100, 3000.0, 4, 2, 40.0, 12.0);

    // second window: three words across a frame boundary, channels 14 to 0, a duplicated channel-15 word and
    // losses in adjacent frames
    base += 700;
    lose_words(base, 15, 3);
    lose_words(base + 30, 14, 3);
    u0.u_adc.inject(base + 50, 15, u0.u_adc.DUPLICATE, 0);
    lose_words(base + 70, 15, 2);
    lose_words(base + 71, 15, 2);
    u0.u_adc.inject(base + 90, 0, u0.u_adc.DUPLICATE, 0);
    lose_words(base + 110, 7, 4);
    u0.u_adc.add_impact(base + 60, 2500.0, 11, 1, 30.0, 9.0);

    // third window: a double loss in the pretrigger and one right at the first hit
    base += 700;
    lose_words(base, 15, 2);
    lose_words(base + 128, 15, 2);
    u0.u_adc.add_impact(base + 129, 3500.0, 0, 2, 40.0, 12.0);

    u0.wait_frames(int'(base + 900 - u0.u_adc.frame));
    finish();
    // worked by hand from the frame rules: 9 or 10 in the first window (the mistag's random tag decides), 10 in the
    // second and 4 in the third
    expect_counter(CNT_FRAME_ERRORS, "FRAME_ERRORS after the directed losses", 23, 24);
    expect_counter(CNT_RECORDS, "RECORDS for three impacts", 3);
  endtask

  `define CRS_FRAME_TESTS `CRS_TEST(frame_loss)

  `define CRS_FRAME_NAMES "frame_loss"
