// resend tests
